// Register file and AXI4-Lite slave

`include "ill_ste_defs.vh"

module ill_ste_regs #(
    parameter BMODE = 0,
    parameter LANES = 16
) (
    input wire aclk,
    input wire aresetn,

    // AXI4-Lite slave
    // Registers are word aligned, so the byte lane bits of the addresses are not
    // decoded. Protection and strobes are ignored, as the interface allows.
    // verilator lint_off UNUSEDSIGNAL
    input wire [`ILL_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input wire [2:0] s_axil_awprot,
    // verilator lint_on UNUSEDSIGNAL
    input wire s_axil_awvalid,
    output wire s_axil_awready,
    input wire [`ILL_AXIL_DATA_W-1:0] s_axil_wdata,
    // verilator lint_off UNUSEDSIGNAL
    input wire [`ILL_AXIL_DATA_W/8-1:0] s_axil_wstrb,
    // verilator lint_on UNUSEDSIGNAL
    input wire s_axil_wvalid,
    output wire s_axil_wready,
    output wire [1:0] s_axil_bresp,
    output wire s_axil_bvalid,
    input wire s_axil_bready,
    // verilator lint_off UNUSEDSIGNAL
    input wire [`ILL_AXIL_ADDR_W-1:0] s_axil_araddr,
    input wire [2:0] s_axil_arprot,
    // verilator lint_on UNUSEDSIGNAL
    input wire s_axil_arvalid,
    output wire s_axil_arready,
    output wire [`ILL_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [1:0] s_axil_rresp,
    output wire s_axil_rvalid,
    input wire s_axil_rready,
    output wire irq,

    // Job stream
    output wire m_job_valid,
    input wire m_job_ready,
    output wire [`ILL_JOB_W-1:0] m_job_data,

    // Completion and counters from the sequencer
    input wire job_done,
    input wire [1:0] job_done_outcome,
    input wire [1:0] job_done_err_resp,
    input wire job_done_err_write,
    input wire [`ILL_ADDR_W-1:0] job_done_err_addr,
    input wire [31:0] job_cycles,
    input wire [31:0] busy_cycles,
    input wire [31:0] level0_cycles,
    input wire [31:0] level1_cycles,
    input wire [31:0] level2_cycles
);

  localparam DATA_W = `ILL_AXIL_DATA_W;
  localparam ADDR_W = `ILL_AXIL_ADDR_W;
  localparam WORD_SHIFT = 2;
  localparam LEVELS = 3;
  localparam ADDR_HI_W = `ILL_ADDR_W - DATA_W;
  localparam COMPLETION_W = 21;
  localparam LANES_W = 5;
  localparam [`ILL_LEVEL_W-1:0] MAX_LEVELS = BMODE ? `ILL_MAX_LEVELS_BMODE : `ILL_MAX_LEVELS_RF;
  localparam [LANES_W-1:0] LANES_FIELD = LANES[LANES_W-1:0];

  // Write channel states
  localparam WRITE_STATE_W = 2;
  localparam [WRITE_STATE_W-1:0] ST_WRITE_IDLE = 2'd0;
  localparam [WRITE_STATE_W-1:0] ST_WRITE_CHECK = 2'd1;
  localparam [WRITE_STATE_W-1:0] ST_WRITE_RESP = 2'd2;

  // AXI4-Lite channel state
  reg [WRITE_STATE_W-1:0] write_state_reg;
  reg [WRITE_STATE_W-1:0] write_state_next;
  reg aw_held_reg;
  reg aw_held_next;
  reg w_held_reg;
  reg w_held_next;
  reg aw_ready_reg;
  reg w_ready_reg;
  reg [ADDR_W-1:0] write_addr_reg;
  reg [DATA_W-1:0] write_data_reg;
  reg ar_ready_reg;
  reg r_valid_reg;
  reg r_valid_next;
  reg [DATA_W-1:0] read_data_reg;
  reg [DATA_W-1:0] read_data;

  // Control registers
  reg [`ILL_ENTRY_W-1:0] entry_code_reg;
  reg [`ILL_IRQ_W-1:0] irq_status_reg;
  reg [`ILL_IRQ_W-1:0] irq_enable_reg;
  reg irq_reg;
  reg [COMPLETION_W-1:0] completion_reg;
  reg [31:0] done_count_reg;
  reg [`ILL_ADDR_W-1:0] err_addr_reg;

  // Staged job
  reg [`ILL_ADDR_W-1:0] frame_a_reg;
  reg [`ILL_ADDR_W-1:0] frame_b_reg;
  reg [`ILL_ADDR_W-1:0] result_reg;
  reg [`ILL_STRIDE_W-1:0] stride_reg;
  reg [`ILL_SAMPLES_W-1:0] samples_reg;
  reg [`ILL_LINES_W-1:0] lines_reg;
  reg [`ILL_SAMPLES_W-1:0] grid_z_reg;
  reg [`ILL_GRID_STEP_X_W-1:0] grid_x_reg;
  reg [`ILL_GRID_STEP_Z_W-1:0] step_z_reg;
  reg [`ILL_GRID_STEP_X_W-1:0] step_x_reg;
  reg [`ILL_GRID_N_W-1:0] grid_nz_reg;
  reg [`ILL_GRID_N_W-1:0] grid_nx_reg;
  reg [`ILL_LEVEL_W-1:0] levels_reg;
  reg format_reg;
  reg [`ILL_STRAIN_WIN_W-1:0] strain_win_reg;
  reg [`ILL_NCC_W-1:0] threshold_reg;
  reg [`ILL_MEAN_W-1:0] mean_window_reg;
  reg [`ILL_TAG_W-1:0] tag_reg;
  reg [`ILL_KA_W-1:0] level_ka_reg[0:LEVELS-1];
  reg [`ILL_KL_W-1:0] level_kl_reg[0:LEVELS-1];
  reg [`ILL_DLOG_W-1:0] level_dlog_reg[0:LEVELS-1];
  reg [`ILL_SA_W-1:0] level_sa_reg[0:LEVELS-1];
  reg [`ILL_SL_W-1:0] level_sl_reg[0:LEVELS-1];

  reg [`ILL_JOB_W-1:0] job_word;
  reg [`ILL_LVL_W-1:0] level_word[0:LEVELS-1];
  reg [`ILL_IRQ_W-1:0] irq_status_next;
  integer level;

  wire entry_done;
  wire [`ILL_ENTRY_W-1:0] entry_code;
  wire [`ILL_QUEUE_COUNT_W-1:0] queue_count;
  wire queue_full;
  wire queue_running;
  wire queue_halted;
  wire [`ILL_TAG_W-1:0] running_tag;
  wire queue_drained;

  wire aw_accept = s_axil_awvalid && s_axil_awready;
  wire w_accept = s_axil_wvalid && s_axil_wready;
  wire b_accept = s_axil_bvalid && s_axil_bready;
  wire ar_accept = s_axil_arvalid && s_axil_arready;
  wire r_accept = s_axil_rvalid && s_axil_rready;
  wire write_fire = (write_state_reg == ST_WRITE_IDLE) && aw_held_reg && w_held_reg;
  wire checking = (write_state_reg == ST_WRITE_CHECK);
  wire [ADDR_W-1:0] read_addr = {s_axil_araddr[ADDR_W-1:WORD_SHIFT], {WORD_SHIFT{1'b0}}};

  wire write_ctrl = write_fire && (write_addr_reg == `ILL_REG_CTRL);
  wire write_submit = write_fire && (write_addr_reg == `ILL_REG_SUBMIT);
  wire write_irq_status = write_fire && (write_addr_reg == `ILL_REG_IRQ_STATUS);
  wire resume = write_ctrl && write_data_reg[`ILL_CTRL_RESUME];
  wire flush = write_ctrl && write_data_reg[`ILL_CTRL_FLUSH];
  wire entry_accept = entry_done && (entry_code == `ILL_ENTRY_OK);
  wire entry_reject = entry_done && (entry_code != `ILL_ENTRY_OK);
  wire job_completed = job_done && (job_done_outcome == `ILL_OUTCOME_DONE);
  wire job_aborted = job_done && (job_done_outcome == `ILL_OUTCOME_ABORTED);

  // Sequence one write at a time
  always @(*) begin
    write_state_next = write_state_reg;
    aw_held_next = aw_held_reg || aw_accept;
    w_held_next = w_held_reg || w_accept;
    case (write_state_reg)
      ST_WRITE_IDLE: begin
        if (write_fire) begin
          aw_held_next = 1'b0;
          w_held_next = 1'b0;
          write_state_next = (write_addr_reg == `ILL_REG_SUBMIT) ? ST_WRITE_CHECK : ST_WRITE_RESP;
        end
      end
      ST_WRITE_CHECK: begin
        if (entry_done) begin
          write_state_next = ST_WRITE_RESP;
        end
      end
      default: begin
        if (b_accept) begin
          write_state_next = ST_WRITE_IDLE;
        end
      end
    endcase
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      write_state_reg <= ST_WRITE_IDLE;
      aw_held_reg <= 1'b0;
      w_held_reg <= 1'b0;
      aw_ready_reg <= 1'b1;
      w_ready_reg <= 1'b1;
    end else begin
      write_state_reg <= write_state_next;
      aw_held_reg <= aw_held_next;
      w_held_reg <= w_held_next;
      aw_ready_reg <= (write_state_next == ST_WRITE_IDLE) && !aw_held_next;
      w_ready_reg <= (write_state_next == ST_WRITE_IDLE) && !w_held_next;
    end
  end

  // Capture the write address and data
  always @(posedge aclk) begin
    if (aw_accept) begin
      write_addr_reg <= {s_axil_awaddr[ADDR_W-1:WORD_SHIFT], {WORD_SHIFT{1'b0}}};
    end
    if (w_accept) begin
      write_data_reg <= s_axil_wdata;
    end
  end

  // Read channel
  always @(*) begin
    r_valid_next = r_valid_reg;
    if (ar_accept) begin
      r_valid_next = 1'b1;
    end else if (r_accept) begin
      r_valid_next = 1'b0;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      r_valid_reg  <= 1'b0;
      ar_ready_reg <= 1'b1;
    end else begin
      r_valid_reg  <= r_valid_next;
      ar_ready_reg <= !r_valid_next;
    end
  end

  // Register the read data from the values before any write of this cycle
  always @(posedge aclk) begin
    if (ar_accept) begin
      read_data_reg <= read_data;
    end
  end

  // Staged job registers
  always @(posedge aclk) begin
    if (!aresetn) begin
      frame_a_reg <= {`ILL_ADDR_W{1'b0}};
      frame_b_reg <= {`ILL_ADDR_W{1'b0}};
      result_reg <= {`ILL_ADDR_W{1'b0}};
      stride_reg <= {`ILL_STRIDE_W{1'b0}};
      samples_reg <= {`ILL_SAMPLES_W{1'b0}};
      lines_reg <= {`ILL_LINES_W{1'b0}};
      grid_z_reg <= {`ILL_SAMPLES_W{1'b0}};
      grid_x_reg <= {`ILL_GRID_STEP_X_W{1'b0}};
      step_z_reg <= {`ILL_GRID_STEP_Z_W{1'b0}};
      step_x_reg <= {`ILL_GRID_STEP_X_W{1'b0}};
      grid_nz_reg <= {`ILL_GRID_N_W{1'b0}};
      grid_nx_reg <= {`ILL_GRID_N_W{1'b0}};
      levels_reg <= {`ILL_LEVEL_W{1'b0}};
      format_reg <= 1'b0;
      strain_win_reg <= {`ILL_STRAIN_WIN_W{1'b0}};
      threshold_reg <= {`ILL_NCC_W{1'b0}};
      mean_window_reg <= {`ILL_MEAN_W{1'b0}};
      tag_reg <= {`ILL_TAG_W{1'b0}};
      for (level = 0; level < LEVELS; level = level + 1) begin
        level_ka_reg[level]   <= {`ILL_KA_W{1'b0}};
        level_kl_reg[level]   <= {`ILL_KL_W{1'b0}};
        level_dlog_reg[level] <= {`ILL_DLOG_W{1'b0}};
        level_sa_reg[level]   <= {`ILL_SA_W{1'b0}};
        level_sl_reg[level]   <= {`ILL_SL_W{1'b0}};
      end
    end else if (write_fire) begin
      case (write_addr_reg)
        `ILL_REG_FRAME_A_LO: frame_a_reg[DATA_W-1:0] <= write_data_reg;
        `ILL_REG_FRAME_A_HI: frame_a_reg[`ILL_ADDR_W-1:DATA_W] <= write_data_reg[ADDR_HI_W-1:0];
        `ILL_REG_FRAME_B_LO: frame_b_reg[DATA_W-1:0] <= write_data_reg;
        `ILL_REG_FRAME_B_HI: frame_b_reg[`ILL_ADDR_W-1:DATA_W] <= write_data_reg[ADDR_HI_W-1:0];
        `ILL_REG_STRIDE: stride_reg <= write_data_reg[`ILL_STRIDE_W-1:0];
        `ILL_REG_FRAME_SIZE: begin
          samples_reg <= write_data_reg[`ILL_FRAME_SAMPLES];
          lines_reg   <= write_data_reg[`ILL_FRAME_LINES];
        end
        `ILL_REG_GRID_FIRST: begin
          grid_z_reg <= write_data_reg[`ILL_GRID_Z];
          grid_x_reg <= write_data_reg[`ILL_GRID_X];
        end
        `ILL_REG_GRID_STEP: begin
          step_z_reg <= write_data_reg[`ILL_GRID_Z];
          step_x_reg <= write_data_reg[`ILL_GRID_X];
        end
        `ILL_REG_GRID_COUNT: begin
          grid_nz_reg <= write_data_reg[`ILL_GRID_NZ];
          grid_nx_reg <= write_data_reg[`ILL_GRID_NX];
        end
        `ILL_REG_JOB_MODE: begin
          levels_reg <= write_data_reg[`ILL_MODE_LEVELS];
          format_reg <= write_data_reg[`ILL_MODE_FORMAT];
        end
        `ILL_REG_STRAIN: begin
          strain_win_reg <= write_data_reg[`ILL_STRAIN_WIN];
          threshold_reg  <= write_data_reg[`ILL_STRAIN_THRESHOLD];
        end
        `ILL_REG_BMODE_MEAN: mean_window_reg <= write_data_reg[`ILL_MEAN_WINDOW];
        `ILL_REG_RESULT_LO: result_reg[DATA_W-1:0] <= write_data_reg;
        `ILL_REG_RESULT_HI: result_reg[`ILL_ADDR_W-1:DATA_W] <= write_data_reg[ADDR_HI_W-1:0];
        `ILL_REG_TAG: tag_reg <= write_data_reg[`ILL_TAG_W-1:0];
        `ILL_REG_LEVEL_KERNEL0: begin
          level_ka_reg[0]   <= write_data_reg[`ILL_LEVEL_KA];
          level_kl_reg[0]   <= write_data_reg[`ILL_LEVEL_KL];
          level_dlog_reg[0] <= write_data_reg[`ILL_LEVEL_DLOG];
        end
        `ILL_REG_LEVEL_SEARCH0: begin
          level_sa_reg[0] <= write_data_reg[`ILL_LEVEL_SA];
          level_sl_reg[0] <= write_data_reg[`ILL_LEVEL_SL];
        end
        `ILL_REG_LEVEL_KERNEL1: begin
          level_ka_reg[1]   <= write_data_reg[`ILL_LEVEL_KA];
          level_kl_reg[1]   <= write_data_reg[`ILL_LEVEL_KL];
          level_dlog_reg[1] <= write_data_reg[`ILL_LEVEL_DLOG];
        end
        `ILL_REG_LEVEL_SEARCH1: begin
          level_sa_reg[1] <= write_data_reg[`ILL_LEVEL_SA];
          level_sl_reg[1] <= write_data_reg[`ILL_LEVEL_SL];
        end
        `ILL_REG_LEVEL_KERNEL2: begin
          level_ka_reg[2]   <= write_data_reg[`ILL_LEVEL_KA];
          level_kl_reg[2]   <= write_data_reg[`ILL_LEVEL_KL];
          level_dlog_reg[2] <= write_data_reg[`ILL_LEVEL_DLOG];
        end
        `ILL_REG_LEVEL_SEARCH2: begin
          level_sa_reg[2] <= write_data_reg[`ILL_LEVEL_SA];
          level_sl_reg[2] <= write_data_reg[`ILL_LEVEL_SL];
        end
        default: begin
        end
      endcase
    end
  end

  // Interrupt causes, where an event wins over a clearing write
  always @(*) begin
    irq_status_next = irq_status_reg;
    if (write_irq_status) begin
      irq_status_next = irq_status_next & ~write_data_reg[`ILL_IRQ_W-1:0];
    end
    if (job_completed) begin
      irq_status_next[`ILL_IRQ_DONE] = 1'b1;
    end
    if (job_aborted) begin
      irq_status_next[`ILL_IRQ_ABORT] = 1'b1;
    end
    if (entry_reject) begin
      irq_status_next[`ILL_IRQ_REJECT] = 1'b1;
    end
    if (queue_drained) begin
      irq_status_next[`ILL_IRQ_IDLE] = 1'b1;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      irq_status_reg <= {`ILL_IRQ_W{1'b0}};
      irq_enable_reg <= {`ILL_IRQ_W{1'b0}};
      irq_reg <= 1'b0;
    end else begin
      irq_status_reg <= irq_status_next;
      if (write_fire && (write_addr_reg == `ILL_REG_IRQ_ENABLE)) begin
        irq_enable_reg <= write_data_reg[`ILL_IRQ_W-1:0];
      end
      irq_reg <= |(irq_status_reg & irq_enable_reg);
    end
  end

  // Entry code of the last submit
  always @(posedge aclk) begin
    if (!aresetn) begin
      entry_code_reg <= `ILL_ENTRY_OK;
    end else if (entry_done) begin
      entry_code_reg <= entry_code;
    end
  end

  // Completion status
  always @(posedge aclk) begin
    if (!aresetn) begin
      completion_reg <= {COMPLETION_W{1'b0}};
      done_count_reg <= 32'd0;
      err_addr_reg   <= {`ILL_ADDR_W{1'b0}};
    end else if (job_done) begin
      completion_reg <= {COMPLETION_W{1'b0}};
      completion_reg[`ILL_COMP_TAG] <= running_tag;
      completion_reg[`ILL_COMP_OUTCOME] <= job_done_outcome;
      done_count_reg <= done_count_reg + 1'b1;
      if (job_aborted) begin
        completion_reg[`ILL_COMP_ERR_RESP] <= job_done_err_resp;
        completion_reg[`ILL_COMP_ERR_WRITE] <= job_done_err_write;
        err_addr_reg <= job_done_err_addr;
      end
    end
  end

  // Assemble the staged job word
  always @(*) begin
    for (level = 0; level < LEVELS; level = level + 1) begin
      level_word[level] = {`ILL_LVL_W{1'b0}};
      level_word[level][`ILL_LVL_KA] = level_ka_reg[level];
      level_word[level][`ILL_LVL_KL] = level_kl_reg[level];
      level_word[level][`ILL_LVL_DLOG] = level_dlog_reg[level];
      level_word[level][`ILL_LVL_SA] = level_sa_reg[level];
      level_word[level][`ILL_LVL_SL] = level_sl_reg[level];
    end
    job_word = {`ILL_JOB_W{1'b0}};
    job_word[`ILL_JOB_FRAME_A] = frame_a_reg;
    job_word[`ILL_JOB_FRAME_B] = frame_b_reg;
    job_word[`ILL_JOB_RESULT] = result_reg;
    job_word[`ILL_JOB_STRIDE] = stride_reg;
    job_word[`ILL_JOB_SAMPLES] = samples_reg;
    job_word[`ILL_JOB_LINES] = lines_reg;
    job_word[`ILL_JOB_GRID_Z] = grid_z_reg;
    job_word[`ILL_JOB_GRID_X] = grid_x_reg;
    job_word[`ILL_JOB_STEP_Z] = step_z_reg;
    job_word[`ILL_JOB_STEP_X] = step_x_reg;
    job_word[`ILL_JOB_NZ] = grid_nz_reg;
    job_word[`ILL_JOB_NX] = grid_nx_reg;
    job_word[`ILL_JOB_LEVELS] = levels_reg;
    job_word[`ILL_JOB_STRAIN_WIN] = strain_win_reg;
    job_word[`ILL_JOB_THRESHOLD] = threshold_reg;
    job_word[`ILL_JOB_MEAN] = mean_window_reg;
    job_word[`ILL_JOB_TAG] = tag_reg;
    job_word[`ILL_JOB_LEVEL0] = level_word[0];
    job_word[`ILL_JOB_LEVEL1] = level_word[1];
    job_word[`ILL_JOB_LEVEL2] = level_word[2];
  end

  // Select the read data
  always @(*) begin
    read_data = {DATA_W{1'b0}};
    case (read_addr)
      `ILL_REG_ID: read_data = `ILL_ID_VALUE;
      `ILL_REG_BUILD: begin
        read_data[0]   = (BMODE != 0);
        read_data[3:2] = MAX_LEVELS;
        read_data[8:4] = LANES_FIELD;
      end
      `ILL_REG_SUBMIT: read_data[`ILL_ENTRY_W-1:0] = entry_code_reg;
      `ILL_REG_STATUS: begin
        read_data[`ILL_STATUS_BUSY] = queue_running;
        read_data[`ILL_STATUS_HALTED] = queue_halted;
        read_data[`ILL_STATUS_CHECKING] = checking;
        read_data[`ILL_STATUS_QUEUE] = queue_count;
        read_data[`ILL_STATUS_ENTRY] = entry_code_reg;
      end
      `ILL_REG_IRQ_STATUS: read_data[`ILL_IRQ_W-1:0] = irq_status_reg;
      `ILL_REG_IRQ_ENABLE: read_data[`ILL_IRQ_W-1:0] = irq_enable_reg;
      `ILL_REG_COMPLETION: read_data[COMPLETION_W-1:0] = completion_reg;
      `ILL_REG_DONE_COUNT: read_data = done_count_reg;
      `ILL_REG_ERR_ADDR_LO: read_data = err_addr_reg[DATA_W-1:0];
      `ILL_REG_ERR_ADDR_HI: read_data[ADDR_HI_W-1:0] = err_addr_reg[`ILL_ADDR_W-1:DATA_W];
      `ILL_REG_VERSION: read_data = `ILL_VERSION_VALUE;
      `ILL_REG_JOB_CYCLES: read_data = job_cycles;
      `ILL_REG_BUSY_CYCLES: read_data = busy_cycles;
      `ILL_REG_LEVEL0_CYCLES: read_data = level0_cycles;
      `ILL_REG_LEVEL1_CYCLES: read_data = level1_cycles;
      `ILL_REG_LEVEL2_CYCLES: read_data = level2_cycles;
      `ILL_REG_FRAME_A_LO: read_data = frame_a_reg[DATA_W-1:0];
      `ILL_REG_FRAME_A_HI: read_data[ADDR_HI_W-1:0] = frame_a_reg[`ILL_ADDR_W-1:DATA_W];
      `ILL_REG_FRAME_B_LO: read_data = frame_b_reg[DATA_W-1:0];
      `ILL_REG_FRAME_B_HI: read_data[ADDR_HI_W-1:0] = frame_b_reg[`ILL_ADDR_W-1:DATA_W];
      `ILL_REG_STRIDE: read_data[`ILL_STRIDE_W-1:0] = stride_reg;
      `ILL_REG_FRAME_SIZE: begin
        read_data[`ILL_FRAME_SAMPLES] = samples_reg;
        read_data[`ILL_FRAME_LINES]   = lines_reg;
      end
      `ILL_REG_GRID_FIRST: begin
        read_data[`ILL_GRID_Z] = grid_z_reg;
        read_data[`ILL_GRID_X] = grid_x_reg;
      end
      `ILL_REG_GRID_STEP: begin
        read_data[`ILL_GRID_Z] = step_z_reg;
        read_data[`ILL_GRID_X] = step_x_reg;
      end
      `ILL_REG_GRID_COUNT: begin
        read_data[`ILL_GRID_NZ] = grid_nz_reg;
        read_data[`ILL_GRID_NX] = grid_nx_reg;
      end
      `ILL_REG_JOB_MODE: begin
        read_data[`ILL_MODE_LEVELS] = levels_reg;
        read_data[`ILL_MODE_FORMAT] = format_reg;
      end
      `ILL_REG_STRAIN: begin
        read_data[`ILL_STRAIN_WIN] = strain_win_reg;
        read_data[`ILL_STRAIN_THRESHOLD] = threshold_reg;
      end
      `ILL_REG_BMODE_MEAN: read_data[`ILL_MEAN_WINDOW] = mean_window_reg;
      `ILL_REG_RESULT_LO: read_data = result_reg[DATA_W-1:0];
      `ILL_REG_RESULT_HI: read_data[ADDR_HI_W-1:0] = result_reg[`ILL_ADDR_W-1:DATA_W];
      `ILL_REG_TAG: read_data[`ILL_TAG_W-1:0] = tag_reg;
      `ILL_REG_LEVEL_KERNEL0: begin
        read_data[`ILL_LEVEL_KA]   = level_ka_reg[0];
        read_data[`ILL_LEVEL_KL]   = level_kl_reg[0];
        read_data[`ILL_LEVEL_DLOG] = level_dlog_reg[0];
      end
      `ILL_REG_LEVEL_SEARCH0: begin
        read_data[`ILL_LEVEL_SA] = level_sa_reg[0];
        read_data[`ILL_LEVEL_SL] = level_sl_reg[0];
      end
      `ILL_REG_LEVEL_KERNEL1: begin
        read_data[`ILL_LEVEL_KA]   = level_ka_reg[1];
        read_data[`ILL_LEVEL_KL]   = level_kl_reg[1];
        read_data[`ILL_LEVEL_DLOG] = level_dlog_reg[1];
      end
      `ILL_REG_LEVEL_SEARCH1: begin
        read_data[`ILL_LEVEL_SA] = level_sa_reg[1];
        read_data[`ILL_LEVEL_SL] = level_sl_reg[1];
      end
      `ILL_REG_LEVEL_KERNEL2: begin
        read_data[`ILL_LEVEL_KA]   = level_ka_reg[2];
        read_data[`ILL_LEVEL_KL]   = level_kl_reg[2];
        read_data[`ILL_LEVEL_DLOG] = level_dlog_reg[2];
      end
      `ILL_REG_LEVEL_SEARCH2: begin
        read_data[`ILL_LEVEL_SA] = level_sa_reg[2];
        read_data[`ILL_LEVEL_SL] = level_sl_reg[2];
      end
      default: begin
      end
    endcase
  end

  ill_ste_entry #(
      .BMODE(BMODE)
  ) u_entry (
      .aclk(aclk),
      .aresetn(aresetn),
      .start(write_submit),
      .job_data(job_word),
      .job_format(format_reg),
      .queue_full(queue_full),
      .done(entry_done),
      .code(entry_code)
  );

  ill_ste_queue u_queue (
      .aclk(aclk),
      .aresetn(aresetn),
      .push(entry_accept),
      .push_data(job_word),
      .resume(resume),
      .flush(flush),
      .m_job_valid(m_job_valid),
      .m_job_ready(m_job_ready),
      .m_job_data(m_job_data),
      .job_done(job_done),
      .job_done_outcome(job_done_outcome),
      .count(queue_count),
      .full(queue_full),
      .running(queue_running),
      .halted(queue_halted),
      .running_tag(running_tag),
      .drained(queue_drained)
  );

  // Hold every ready, valid and the interrupt low through reset. The ready
  // registers reset high, so a transfer in the first cycle after reset is taken.
  assign s_axil_awready = aresetn && aw_ready_reg;
  assign s_axil_wready = aresetn && w_ready_reg;
  assign s_axil_bvalid = aresetn && (write_state_reg == ST_WRITE_RESP);
  assign s_axil_bresp = `ILL_AXI_RESP_OKAY;
  assign s_axil_arready = aresetn && ar_ready_reg;
  assign s_axil_rvalid = aresetn && r_valid_reg;
  assign s_axil_rdata = read_data_reg;
  assign s_axil_rresp = `ILL_AXI_RESP_OKAY;
  assign irq = aresetn && irq_reg;

endmodule
