// Beamformer tap array

`include "ill_pwb_defs.vh"

module ill_pwb_taps (
    input wire aclk,
    input wire aresetn,
    input wire [`ILL_PWB_CFG_W-1:0] cfg,
    input wire [`ILL_PWB_APOD_W-1:0] cfg_apod,
    input wire job_flush,
    input wire s_row_valid,
    output wire s_row_ready,
    input wire [`ILL_PWB_POS_W-1:0] s_row_base0,
    input wire [`ILL_PWB_POS_W-1:0] s_row_base1,
    input wire [`ILL_PWB_GENERATORS*`ILL_PWB_RX64_W-1:0] s_row_rx,
    input wire [`ILL_PWB_GENERATORS*`ILL_PWB_WEIGHT_W-1:0] s_row_weight,
    input wire s_row_first,
    input wire s_row_last,
    input wire s_row_half,
    input wire s_row_half_last,
    input wire s_row_lane1,
    input wire [1:0] half_filled,
    output wire [1:0] half_release,
    output wire rd_half,
    output wire [`ILL_PWB_BANKS-1:0] rd_en,
    output wire [`ILL_PWB_BANKS*`ILL_PWB_BANK_ADDR_W-1:0] rd_addr,
    input wire [`ILL_PWB_BANKS*`ILL_PWB_WORD_W-1:0] rd_data,
    output wire m_sum_valid,
    input wire m_sum_ready,
    output wire [`ILL_PWB_LANE_SUM_W-1:0] m_sum0,
    output wire [`ILL_PWB_LANE_SUM_W-1:0] m_sum1,
    output wire m_sum_last,
    output wire count_busy,
    output wire count_start,
    output wire count_stall
);

  localparam CHANNELS = `ILL_PWB_CHANNELS;
  localparam GENERATORS = `ILL_PWB_GENERATORS;
  localparam BANKS = `ILL_PWB_BANKS;
  localparam BANK_CHANNELS = `ILL_PWB_TAPS_BANK_CHANNELS;
  localparam POS_W = `ILL_PWB_POS_W;
  localparam RX_W = `ILL_PWB_RX64_W;
  localparam WEIGHT_W = `ILL_PWB_WEIGHT_W;
  localparam WORD_W = `ILL_PWB_TAPS_WORD_W;
  localparam DATA_W = `ILL_PWB_WORD_W;
  localparam WORD_IDX_W = `ILL_PWB_WORD_IDX_W;
  localparam ADDR_W = `ILL_PWB_BANK_ADDR_W;
  localparam TAP_W = `ILL_PWB_TAPS_TAP_W;
  localparam WINDOW_W = `ILL_PWB_TAPS_WINDOW_SAMPLES * `ILL_PWB_SAMPLE_W;
  localparam PRODUCT_W = `ILL_PWB_PRODUCT_W;
  localparam SUM_W = `ILL_PWB_LANE_SUM_W;
  localparam ROW_W = 2 * POS_W + GENERATORS * (RX_W + WEIGHT_W) + 5;
  localparam QUEUE_DEPTH = `ILL_PWB_TAPS_QUEUE_DEPTH;
  localparam QUEUE_W = 2 * SUM_W + 1;
  localparam COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam [COUNT_W-1:0] QUEUE_FULL = QUEUE_DEPTH;

  // Rows after the window stage: read, blend, weight, product, then the
  // four stages of the adder tree
  localparam TAP_LATENCY = 4;
  localparam TREE_LATENCY = 4;
  localparam LATENCY = TAP_LATENCY + TREE_LATENCY;

  // Configuration and weight table used elsewhere in the datapath
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`ILL_PWB_CFG_W-1:0] unused_cfg = cfg;
  wire [`ILL_PWB_APOD_W-1:0] unused_apod = cfg_apod;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`ILL_PWB_SAMPLES_W-1:0] samples = cfg[`ILL_PWB_CFG_SAMPLES];

  // Register the input rows
  wire row_valid;
  wire [ROW_W-1:0] row_data;
  wire position_free;

  ill_skid #(
      .WIDTH(ROW_W)
  ) u_row_skid (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_valid(s_row_valid),
      .s_ready(s_row_ready),
      .s_data({
        s_row_first,
        s_row_last,
        s_row_half,
        s_row_half_last,
        s_row_lane1,
        s_row_weight,
        s_row_rx,
        s_row_base1,
        s_row_base0
      }),
      .m_valid(row_valid),
      .m_ready(position_free),
      .m_data(row_data)
  );

  wire [POS_W-1:0] row_base0 = row_data[POS_W-1:0];
  wire [POS_W-1:0] row_base1 = row_data[2*POS_W-1:POS_W];
  wire [GENERATORS*RX_W-1:0] row_rx = row_data[2*POS_W+:GENERATORS*RX_W];
  wire [GENERATORS*WEIGHT_W-1:0] row_weight = row_data[2*POS_W+GENERATORS*RX_W+:GENERATORS*WEIGHT_W];
  wire row_lane1 = row_data[ROW_W-5];
  wire row_half_last = row_data[ROW_W-4];
  wire row_half = row_data[ROW_W-3];
  wire row_last = row_data[ROW_W-2];
  wire row_first = row_data[ROW_W-1];

  // Position and analysis stage flags
  reg position_valid_reg;
  reg position_first_reg;
  reg position_last_reg;
  reg position_half_reg;
  reg position_half_last_reg;
  reg position_lane1_reg;
  reg analysis_valid_reg;
  reg analysis_first_reg;
  reg analysis_last_reg;
  reg analysis_half_reg;
  reg analysis_half_last_reg;

  // Pass and window control
  reg pass_open_reg;
  reg read_half_reg;
  reg [1:0] release_reg;
  reg [COUNT_W-1:0] occupancy_reg;
  reg room_reg;
  reg [LATENCY-1:0] pipe_valid_reg;
  reg [LATENCY-1:0] pipe_last_reg;
  reg count_busy_reg;
  reg count_start_reg;
  reg count_stall_reg;

  wire [CHANNELS-1:0] window_ready;
  wire queue_pop = m_sum_valid && m_sum_ready;

  // Take a row through the window stage when every in-aperture tap has its
  // words, its half is filled and the output queue has room
  wire row_filled = half_filled[analysis_half_reg];
  wire words_ready = &window_ready;
  wire go = analysis_valid_reg && row_filled && room_reg && words_ready;
  wire row_start = analysis_valid_reg && (analysis_first_reg || !pass_open_reg);
  wire analysis_load = position_valid_reg && (!analysis_valid_reg || go);
  assign position_free = !position_valid_reg || analysis_load;
  wire position_load = row_valid && position_free;

  // Step the front stages
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      position_valid_reg <= 1'b0;
      analysis_valid_reg <= 1'b0;
      analysis_first_reg <= 1'b0;
    end else begin
      if (position_free) begin
        position_valid_reg <= row_valid;
      end
      if (analysis_load) begin
        analysis_valid_reg <= 1'b1;
        analysis_first_reg <= position_first_reg;
      end else begin
        if (go) begin
          analysis_valid_reg <= 1'b0;
        end
        if (row_start) begin
          analysis_first_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge aclk) begin
    if (position_load) begin
      position_first_reg <= row_first;
      position_last_reg <= row_last;
      position_half_reg <= row_half;
      position_half_last_reg <= row_half_last;
      position_lane1_reg <= row_lane1;
    end
    if (analysis_load) begin
      analysis_last_reg <= position_last_reg;
      analysis_half_reg <= position_half_reg;
      analysis_half_last_reg <= position_half_last_reg;
    end
  end

  // Open the pass at its first row and close it when its last row goes
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      pass_open_reg <= 1'b0;
      read_half_reg <= 1'b0;
      release_reg   <= 2'b00;
    end else begin
      if (go && analysis_last_reg) begin
        pass_open_reg <= 1'b0;
      end else if (row_start) begin
        pass_open_reg <= 1'b1;
      end
      if (row_start) begin
        read_half_reg <= analysis_half_reg;
      end
      release_reg <= {2{go && analysis_last_reg && analysis_half_last_reg}} &
          {analysis_half_reg, !analysis_half_reg};
    end
  end

  // Count rows between the window stage and the output queue
  wire [COUNT_W-1:0] occupancy_next = occupancy_reg + {{(COUNT_W - 1) {1'b0}}, go} -
      {{(COUNT_W - 1) {1'b0}}, queue_pop};

  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      occupancy_reg <= {COUNT_W{1'b0}};
      room_reg <= 1'b0;
      pipe_valid_reg <= {LATENCY{1'b0}};
    end else begin
      occupancy_reg <= occupancy_next;
      room_reg <= (occupancy_next != QUEUE_FULL);
      pipe_valid_reg <= {pipe_valid_reg[LATENCY-2:0], go};
    end
  end

  always @(posedge aclk) begin
    pipe_last_reg <= {pipe_last_reg[LATENCY-2:0], analysis_last_reg};
  end

  // Report the cycle counters
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      count_busy_reg  <= 1'b0;
      count_start_reg <= 1'b0;
      count_stall_reg <= 1'b0;
    end else begin
      count_busy_reg  <= go;
      count_start_reg <= analysis_valid_reg && row_filled && !words_ready;
      count_stall_reg <= analysis_valid_reg && row_filled && words_ready && !room_reg;
    end
  end

  // Build each channel's positions, window and two taps
  wire [CHANNELS*WORD_W-1:0] target;
  wire [CHANNELS*2-1:0] need;
  wire [CHANNELS-1:0] live;
  wire [CHANNELS-1:0] fault;
  wire [CHANNELS*TAP_W-1:0] tap0;
  wire [CHANNELS*TAP_W-1:0] tap1;
  wire [CHANNELS-1:0] seek;
  wire [CHANNELS-1:0] grant;
  wire [CHANNELS-1:0] land_valid;
  wire [CHANNELS-1:0] request_valid;
  wire [CHANNELS-1:0] request_high;
  wire [CHANNELS*WORD_IDX_W-1:0] request_word;
  wire [BANKS*2-1:0] land_word;
  wire [CHANNELS*PRODUCT_W-1:0] products0;
  wire [CHANNELS*PRODUCT_W-1:0] products1;

  // In-aperture taps outside their window are reported by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CHANNELS-1:0] unused_fault = fault;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar channel;
  genvar bank;
  generate
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin : g_channel
      localparam BANK = channel % BANKS;

      wire [WINDOW_W-1:0] window;

      ill_pwb_taps_track u_track (
          .aclk(aclk),
          .position_load(position_load),
          .analysis_load(analysis_load),
          .samples(samples),
          .row_lane1(row_lane1),
          .base0(row_base0),
          .base1(row_base1),
          .rx0(row_rx[(channel+1)*RX_W+:RX_W]),
          .rx1(row_rx[channel*RX_W+:RX_W]),
          .weight0(row_weight[(channel+1)*WEIGHT_W+:WEIGHT_W]),
          .weight1(row_weight[channel*WEIGHT_W+:WEIGHT_W]),
          .position_lane1(position_lane1_reg),
          .target(target[channel*WORD_W+:WORD_W]),
          .need(need[channel*2+:2]),
          .live(live[channel]),
          .fault(fault[channel]),
          .tap0(tap0[channel*TAP_W+:TAP_W]),
          .tap1(tap1[channel*TAP_W+:TAP_W])
      );

      ill_pwb_taps_window u_window (
          .aclk(aclk),
          .aresetn(aresetn),
          .flush(job_flush),
          .row_valid(analysis_valid_reg),
          .row_start(row_start),
          .target(target[channel*WORD_W+:WORD_W]),
          .need(need[channel*2+:2]),
          .live(live[channel]),
          .grant(grant[channel]),
          .land_valid(land_valid[channel]),
          .land_word(land_word[BANK*2+:2]),
          .land_data(rd_data[BANK*DATA_W+:DATA_W]),
          .ready(window_ready[channel]),
          .seek(seek[channel]),
          .request_valid(request_valid[channel]),
          .request_high(request_high[channel]),
          .request_word(request_word[channel*WORD_IDX_W+:WORD_IDX_W]),
          .window(window)
      );

      ill_pwb_taps_tap u_tap0 (
          .aclk(aclk),
          .tap(tap0[channel*TAP_W+:TAP_W]),
          .window(window),
          .product(products0[channel*PRODUCT_W+:PRODUCT_W])
      );

      ill_pwb_taps_tap u_tap1 (
          .aclk(aclk),
          .tap(tap1[channel*TAP_W+:TAP_W]),
          .window(window),
          .product(products1[channel*PRODUCT_W+:PRODUCT_W])
      );
    end

    // Fetch the words of each bank's channels: b, b + 16 and so on
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [BANK_CHANNELS-1:0] bank_request_valid;
      wire [BANK_CHANNELS-1:0] bank_request_high;
      wire [BANK_CHANNELS*WORD_IDX_W-1:0] bank_request_word;
      wire [BANK_CHANNELS-1:0] bank_seek;
      wire [BANK_CHANNELS-1:0] bank_grant;
      wire [BANK_CHANNELS-1:0] bank_land_valid;
      genvar slot;

      for (slot = 0; slot < BANK_CHANNELS; slot = slot + 1) begin : g_slot
        assign bank_request_valid[slot] = request_valid[slot*BANKS+bank];
        assign bank_request_high[slot] = request_high[slot*BANKS+bank];
        assign bank_request_word[slot*WORD_IDX_W+:WORD_IDX_W] =
            request_word[(slot*BANKS+bank)*WORD_IDX_W+:WORD_IDX_W];
        assign bank_seek[slot] = seek[slot*BANKS+bank];
        assign grant[slot*BANKS+bank] = bank_grant[slot];
        assign land_valid[slot*BANKS+bank] = bank_land_valid[slot];
      end

      ill_pwb_taps_bank u_bank (
          .aclk(aclk),
          .aresetn(aresetn),
          .flush(job_flush),
          .open(pass_open_reg),
          .enable(pass_open_reg && half_filled[read_half_reg]),
          .request_valid(bank_request_valid),
          .request_high(bank_request_high),
          .request_word(bank_request_word),
          .seek(bank_seek),
          .grant(bank_grant),
          .rd_en(rd_en[bank]),
          .rd_addr(rd_addr[bank*ADDR_W+:ADDR_W]),
          .land_valid(bank_land_valid),
          .land_word(land_word[bank*2+:2])
      );
    end
  endgenerate

  // Sum each lane
  wire [SUM_W-1:0] sum0;
  wire [SUM_W-1:0] sum1;

  ill_pwb_taps_tree #(
      .INPUTS (CHANNELS),
      .INPUT_W(PRODUCT_W)
  ) u_tree0 (
      .aclk  (aclk),
      .values(products0),
      .sum   (sum0)
  );

  ill_pwb_taps_tree #(
      .INPUTS (CHANNELS),
      .INPUT_W(PRODUCT_W)
  ) u_tree1 (
      .aclk  (aclk),
      .values(products1),
      .sum   (sum1)
  );

  // Queue the sums. The occupancy count keeps it from filling, so its ready
  // is never looked at.
  wire queue_ready;
  wire [QUEUE_W-1:0] queue_data;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [COUNT_W-1:0] unused_queue_count;
  wire unused_queue_ready = queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  ill_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .s_valid(pipe_valid_reg[LATENCY-1]),
      .s_ready(queue_ready),
      .s_data({pipe_last_reg[LATENCY-1], sum1, sum0}),
      .m_valid(m_sum_valid),
      .m_ready(m_sum_ready),
      .m_data(queue_data),
      .count(unused_queue_count)
  );

  assign m_sum0 = queue_data[SUM_W-1:0];
  assign m_sum1 = queue_data[2*SUM_W-1:SUM_W];
  assign m_sum_last = queue_data[QUEUE_W-1];

  assign half_release = release_reg;
  assign rd_half = read_half_reg;
  assign count_busy = count_busy_reg;
  assign count_start = count_start_reg;
  assign count_stall = count_stall_reg;

endmodule
