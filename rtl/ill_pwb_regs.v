// Beamformer register unit

`include "ill_pwb_defs.vh"

module ill_pwb_regs (
    input wire aclk,
    input wire aresetn,

    // Register slave. Registers are word aligned, so the byte lane bits of the
    // addresses are not decoded. Protection and strobes are ignored, as the
    // interface allows.
    // verilator lint_off UNUSEDSIGNAL
    input wire [`ILL_PWB_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input wire [2:0] s_axil_awprot,
    // verilator lint_on UNUSEDSIGNAL
    input wire s_axil_awvalid,
    output wire s_axil_awready,
    input wire [`ILL_PWB_AXIL_DATA_W-1:0] s_axil_wdata,
    // verilator lint_off UNUSEDSIGNAL
    input wire [`ILL_PWB_AXIL_DATA_W/8-1:0] s_axil_wstrb,
    // verilator lint_on UNUSEDSIGNAL
    input wire s_axil_wvalid,
    output wire s_axil_wready,
    output wire [1:0] s_axil_bresp,
    output wire s_axil_bvalid,
    input wire s_axil_bready,
    // verilator lint_off UNUSEDSIGNAL
    input wire [`ILL_PWB_AXIL_ADDR_W-1:0] s_axil_araddr,
    input wire [2:0] s_axil_arprot,
    // verilator lint_on UNUSEDSIGNAL
    input wire s_axil_arvalid,
    output wire s_axil_arready,
    output wire [`ILL_PWB_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [1:0] s_axil_rresp,
    output wire s_axil_rvalid,
    input wire s_axil_rready,
    output wire irq,

    // Job start
    output wire m_job_valid,
    input wire m_job_ready,
    output wire [`ILL_ADDR_W-1:0] m_job_addr,

    // Job completion
    input wire job_done,
    input wire [`ILL_PWB_TAG_W-1:0] done_tag,
    input wire [`ILL_PWB_DONE_STATUS_W-1:0] done_status,
    input wire [`ILL_PWB_SATURATED_W-1:0] done_saturated,
    input wire [`ILL_ADDR_W-1:0] done_err_addr,

    // Entry check and band plan
    input wire checking,
    input wire plan_valid,
    input wire [`ILL_PWB_ROWS_W-1:0] plan_rows,
    input wire [`ILL_PWB_BANDS_W-1:0] plan_bands,

    // Cycle strobes
    input wire count_fill,
    input wire count_start,
    input wire count_busy,
    input wire count_stall
);

  localparam ADDR_W = `ILL_PWB_AXIL_ADDR_W;
  localparam DATA_W = `ILL_PWB_AXIL_DATA_W;
  localparam WORD_W = ADDR_W - 2;
  localparam COUNTER_W = `ILL_PWB_COUNTER_W;
  localparam TAG_W = `ILL_PWB_TAG_W;
  localparam STATUS_W = `ILL_PWB_DONE_STATUS_W;
  localparam SATURATED_W = `ILL_PWB_SATURATED_W;
  localparam ROWS_W = `ILL_PWB_ROWS_W;
  localparam BANDS_W = `ILL_PWB_BANDS_W;
  localparam IRQ_W = `ILL_PWB_IRQ_W;
  localparam ALIGN_W = `ILL_PWB_DESC_ALIGN_BITS;
  localparam ERR_HIGH_W = `ILL_ADDR_W - DATA_W;
  localparam SUBMIT_HIGH_W = `ILL_ADDR_W - DATA_W;
  localparam RECORD_W = TAG_W + STATUS_W + SATURATED_W + 2 * COUNTER_W;
  localparam [COUNTER_W-1:0] COUNTER_ZERO = {COUNTER_W{1'b0}};
  localparam [COUNTER_W-1:0] COUNTER_ONE = {{(COUNTER_W - 1) {1'b0}}, 1'b1};
  localparam [1:0] RESP_OKAY = `ILL_AXI_RESP_OKAY;

  // Write channel
  reg aw_held_reg;
  reg [WORD_W-1:0] aw_word_reg;
  reg w_held_reg;
  reg [DATA_W-1:0] w_data_reg;
  reg b_valid_reg;

  // Read channel
  reg r_valid_reg;
  reg [DATA_W-1:0] r_data_reg;
  reg [DATA_W-1:0] read_data;

  // Registers
  reg [SUBMIT_HIGH_W-1:0] submit_high_reg;
  reg [1:0] submit_code_reg;
  reg [1:0] submit_code;
  reg [IRQ_W-1:0] irq_status_reg;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg irq_reg;
  reg [COUNTER_W-1:0] done_count_reg;
  reg [`ILL_ADDR_W-1:0] err_addr_reg;

  // Job counters
  reg [COUNTER_W-1:0] job_cycles_reg;
  reg [COUNTER_W-1:0] job_cycles_next;
  reg [COUNTER_W-1:0] job_busy_reg;
  reg [COUNTER_W-1:0] job_busy_next;
  reg [COUNTER_W-1:0] fill_cycles_reg;
  reg [COUNTER_W-1:0] start_cycles_reg;
  reg [COUNTER_W-1:0] stall_cycles_reg;
  reg [ROWS_W-1:0] band_rows_reg;
  reg [BANDS_W-1:0] band_count_reg;

  // Queue and completion records
  wire queue_full;
  wire queue_empty_next;
  wire job_running;
  wire queue_halted;
  wire [`ILL_PWB_QUEUE_COUNT_W-1:0] queue_count;
  wire record_room;
  wire record_valid;
  wire [RECORD_W-1:0] record_data;
  wire [`ILL_PWB_COMP_COUNT_W-1:0] record_count;

  // Decode the write, held until both halves are in
  wire write_fire = aw_held_reg && w_held_reg;
  wire [ADDR_W-1:0] write_offset = {aw_word_reg, 2'b00};
  wire write_ctrl = write_fire && (write_offset == `ILL_PWB_REG_CTRL);
  wire write_submit = write_fire && (write_offset == `ILL_PWB_REG_SUBMIT_LO);
  wire write_submit_high = write_fire && (write_offset == `ILL_PWB_REG_SUBMIT_HI);
  wire write_irq_status = write_fire && (write_offset == `ILL_PWB_REG_IRQ_STATUS);
  wire write_irq_enable = write_fire && (write_offset == `ILL_PWB_REG_IRQ_ENABLE);

  wire resume = write_ctrl && w_data_reg[`ILL_PWB_CTRL_RESUME];
  wire flush = write_ctrl && w_data_reg[`ILL_PWB_CTRL_FLUSH];
  wire pop = write_ctrl && w_data_reg[`ILL_PWB_CTRL_POP];

  wire submit_misaligned = |w_data_reg[ALIGN_W-1:0];
  wire push = write_submit && (submit_code == `ILL_PWB_SUBMIT_OK);
  wire refused = write_submit && (submit_code != `ILL_PWB_SUBMIT_OK);
  wire [`ILL_ADDR_W-1:0] submit_addr = {submit_high_reg, w_data_reg};

  wire job_start = m_job_valid && m_job_ready;
  wire abort = job_done && (done_status[`ILL_PWB_COMP_CODE] == `ILL_PWB_CODE_ABORTED);

  wire read_start = s_axil_arvalid && s_axil_arready;
  wire [ADDR_W-1:0] read_offset = {s_axil_araddr[ADDR_W-1:2], 2'b00};

  // Interrupt causes
  reg [IRQ_W-1:0] irq_set;
  wire [IRQ_W-1:0] irq_clear = write_irq_status ? w_data_reg[IRQ_W-1:0] : {IRQ_W{1'b0}};

  // Oldest completion record, zero when none is held
  wire [RECORD_W-1:0] record_head = record_valid ? record_data : {RECORD_W{1'b0}};
  wire [TAG_W-1:0] head_tag;
  wire [STATUS_W-1:0] head_status;
  wire [SATURATED_W-1:0] head_saturated;
  wire [COUNTER_W-1:0] head_cycles;
  wire [COUNTER_W-1:0] head_busy;
  assign {head_busy, head_cycles, head_saturated, head_status, head_tag} = record_head;

  // Set the causes of this cycle
  always @(*) begin
    irq_set = {IRQ_W{1'b0}};
    irq_set[`ILL_PWB_IRQ_DONE] = job_done;
    irq_set[`ILL_PWB_IRQ_ABORT] = abort;
    irq_set[`ILL_PWB_IRQ_REFUSED] = refused;
    irq_set[`ILL_PWB_IRQ_IDLE] = job_done && queue_empty_next;
  end

  // Submit code, a full queue reported first
  always @(*) begin
    if (queue_full) begin
      submit_code = `ILL_PWB_SUBMIT_FULL;
    end else if (submit_misaligned) begin
      submit_code = `ILL_PWB_SUBMIT_ALIGN;
    end else begin
      submit_code = `ILL_PWB_SUBMIT_OK;
    end
  end

  // Accept one write at a time
  always @(posedge aclk) begin
    if (!aresetn) begin
      aw_held_reg <= 1'b0;
      w_held_reg  <= 1'b0;
      b_valid_reg <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_reg <= 1'b1;
      end else if (write_fire) begin
        aw_held_reg <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held_reg <= 1'b1;
      end else if (write_fire) begin
        w_held_reg <= 1'b0;
      end
      if (write_fire) begin
        b_valid_reg <= 1'b1;
      end else if (s_axil_bready) begin
        b_valid_reg <= 1'b0;
      end
    end
  end

  // Capture the write address and data
  always @(posedge aclk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_word_reg <= s_axil_awaddr[ADDR_W-1:2];
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data_reg <= s_axil_wdata;
    end
  end

  // Accept one read at a time
  always @(posedge aclk) begin
    if (!aresetn) begin
      r_valid_reg <= 1'b0;
    end else if (read_start) begin
      r_valid_reg <= 1'b1;
    end else if (s_axil_rready) begin
      r_valid_reg <= 1'b0;
    end
  end

  // Sample the read data before any change of this cycle
  always @(posedge aclk) begin
    if (read_start) begin
      r_data_reg <= read_data;
    end
  end

  // Select the read data
  always @(*) begin
    read_data = {DATA_W{1'b0}};
    case (read_offset)
      `ILL_PWB_REG_ID: read_data = `ILL_PWB_ID_VALUE;
      `ILL_PWB_REG_VERSION: read_data = `ILL_PWB_VERSION_VALUE;
      `ILL_PWB_REG_SUBMIT_LO: read_data[1:0] = submit_code_reg;
      `ILL_PWB_REG_SUBMIT_HI: read_data[SUBMIT_HIGH_W-1:0] = submit_high_reg;
      `ILL_PWB_REG_STATUS: begin
        read_data[`ILL_PWB_STATUS_BUSY] = job_running;
        read_data[`ILL_PWB_STATUS_HALTED] = queue_halted;
        read_data[`ILL_PWB_STATUS_CHECKING] = checking;
        read_data[`ILL_PWB_STATUS_QUEUE] = queue_count;
        read_data[`ILL_PWB_STATUS_COMP] = record_count;
        read_data[`ILL_PWB_STATUS_SUBMIT] = submit_code_reg;
      end
      `ILL_PWB_REG_IRQ_STATUS: read_data[IRQ_W-1:0] = irq_status_reg;
      `ILL_PWB_REG_IRQ_ENABLE: read_data[IRQ_W-1:0] = irq_enable_reg;
      `ILL_PWB_REG_COMP_TAG: read_data = head_tag;
      `ILL_PWB_REG_COMP_STATUS: begin
        read_data[STATUS_W-1:0] = head_status;
        read_data[`ILL_PWB_COMP_VALID] = record_valid;
      end
      `ILL_PWB_REG_COMP_SATURATED: read_data[SATURATED_W-1:0] = head_saturated;
      `ILL_PWB_REG_COMP_CYCLES: read_data = head_cycles;
      `ILL_PWB_REG_COMP_BUSY: read_data = head_busy;
      `ILL_PWB_REG_DONE_COUNT: read_data = done_count_reg;
      `ILL_PWB_REG_ERR_ADDR_LO: read_data = err_addr_reg[DATA_W-1:0];
      `ILL_PWB_REG_ERR_ADDR_HI: read_data[ERR_HIGH_W-1:0] = err_addr_reg[`ILL_ADDR_W-1:DATA_W];
      `ILL_PWB_REG_FILL_CYCLES: read_data = fill_cycles_reg;
      `ILL_PWB_REG_START_CYCLES: read_data = start_cycles_reg;
      `ILL_PWB_REG_STALL_CYCLES: read_data = stall_cycles_reg;
      `ILL_PWB_REG_BANDS: begin
        read_data[`ILL_PWB_BANDS_ROWS]  = band_rows_reg;
        read_data[`ILL_PWB_BANDS_COUNT] = band_count_reg;
      end
      default: read_data = {DATA_W{1'b0}};
    endcase
  end

  // Software registers
  always @(posedge aclk) begin
    if (!aresetn) begin
      submit_high_reg <= {SUBMIT_HIGH_W{1'b0}};
      submit_code_reg <= `ILL_PWB_SUBMIT_OK;
      irq_enable_reg  <= {IRQ_W{1'b0}};
    end else begin
      if (write_submit_high) begin
        submit_high_reg <= w_data_reg[SUBMIT_HIGH_W-1:0];
      end
      if (write_submit) begin
        submit_code_reg <= submit_code;
      end
      if (write_irq_enable) begin
        irq_enable_reg <= w_data_reg[IRQ_W-1:0];
      end
    end
  end

  // Interrupt, where an event wins over a clearing write
  always @(posedge aclk) begin
    if (!aresetn) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_reg <= 1'b0;
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_set;
      irq_reg <= |(irq_status_reg & irq_enable_reg);
    end
  end

  // Completion count and error address
  always @(posedge aclk) begin
    if (!aresetn) begin
      done_count_reg <= COUNTER_ZERO;
      err_addr_reg   <= {`ILL_ADDR_W{1'b0}};
    end else begin
      if (job_done) begin
        done_count_reg <= done_count_reg + COUNTER_ONE;
      end
      if (abort) begin
        err_addr_reg <= done_err_addr;
      end
    end
  end

  // Count the running job's cycles for its record
  always @(*) begin
    job_cycles_next = job_cycles_reg;
    job_busy_next   = job_busy_reg;
    if (job_start) begin
      job_cycles_next = COUNTER_ZERO;
      job_busy_next   = COUNTER_ZERO;
    end else if (job_running) begin
      job_cycles_next = job_cycles_reg + COUNTER_ONE;
      if (count_busy) begin
        job_busy_next = job_busy_reg + COUNTER_ONE;
      end
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      job_cycles_reg <= COUNTER_ZERO;
      job_busy_reg   <= COUNTER_ZERO;
    end else begin
      job_cycles_reg <= job_cycles_next;
      job_busy_reg   <= job_busy_next;
    end
  end

  // Count the diagnostic strobes of the running job
  always @(posedge aclk) begin
    if (!aresetn || job_start) begin
      fill_cycles_reg  <= COUNTER_ZERO;
      start_cycles_reg <= COUNTER_ZERO;
      stall_cycles_reg <= COUNTER_ZERO;
    end else if (job_running) begin
      if (count_fill) begin
        fill_cycles_reg <= fill_cycles_reg + COUNTER_ONE;
      end
      if (count_start) begin
        start_cycles_reg <= start_cycles_reg + COUNTER_ONE;
      end
      if (count_stall) begin
        stall_cycles_reg <= stall_cycles_reg + COUNTER_ONE;
      end
    end
  end

  // Keep the band plan of the accepted job
  always @(posedge aclk) begin
    if (!aresetn || job_start) begin
      band_rows_reg  <= {ROWS_W{1'b0}};
      band_count_reg <= {BANDS_W{1'b0}};
    end else if (plan_valid) begin
      band_rows_reg  <= plan_rows;
      band_count_reg <= plan_bands;
    end
  end

  ill_pwb_queue u_queue (
      .aclk       (aclk),
      .aresetn    (aresetn),
      .push       (push),
      .push_addr  (submit_addr),
      .flush      (flush),
      .resume     (resume),
      .job_done   (job_done),
      .abort      (abort),
      .record_room(record_room),
      .m_job_valid(m_job_valid),
      .m_job_ready(m_job_ready),
      .m_job_addr (m_job_addr),
      .count      (queue_count),
      .full       (queue_full),
      .empty_next (queue_empty_next),
      .running    (job_running),
      .halted     (queue_halted)
  );

  // Completion records. A job starts only while a record entry is free, so
  // the completion push is always taken.
  ill_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(`ILL_PWB_COMP_DEPTH)
  ) u_records (
      .clk    (aclk),
      .aresetn(aresetn),
      .flush  (1'b0),
      .s_valid(job_done),
      .s_ready(record_room),
      .s_data ({job_busy_next, job_cycles_next, done_saturated, done_status, done_tag}),
      .m_valid(record_valid),
      .m_ready(pop),
      .m_data (record_data),
      .count  (record_count)
  );

  // Hold every ready, valid and the interrupt low through reset
  assign s_axil_awready = aresetn && !aw_held_reg && !b_valid_reg;
  assign s_axil_wready = aresetn && !w_held_reg && !b_valid_reg;
  assign s_axil_bresp = RESP_OKAY;
  assign s_axil_bvalid = aresetn && b_valid_reg;
  assign s_axil_arready = aresetn && !r_valid_reg;
  assign s_axil_rdata = r_data_reg;
  assign s_axil_rresp = RESP_OKAY;
  assign s_axil_rvalid = aresetn && r_valid_reg;
  assign irq = aresetn && irq_reg;

endmodule
