// Kernel walk, displacement field and search centres

`include "ill_ste_defs.vh"

module ill_ste_seq_field #(
    parameter BMODE = 0
) (
    input wire aclk,
    input wire aresetn,
    input wire flush,

    // Level
    input wire level_start,
    input wire first_level,
    input wire read_select,
    input wire [`ILL_DLOG_W-1:0] level_dlog,
    input wire [`ILL_DLOG_W-1:0] previous_dlog,
    input wire [`ILL_SAMPLES_W-1:0] grid_z,
    input wire [`ILL_LINES_W-1:0] grid_x,
    input wire [`ILL_GRID_STEP_Z_W-1:0] step_z,
    input wire [`ILL_GRID_STEP_X_W-1:0] step_x,
    input wire [`ILL_GRID_N_W-1:0] count_z,
    input wire [`ILL_GRID_N_W-1:0] count_x,

    // Field writes
    input wire field_wr_valid,
    input wire field_wr_select,
    input wire [$clog2(`ILL_FIELD_DEPTH)-1:0] field_wr_addr,
    input wire [`ILL_FIELD_W-1:0] field_wr_data,

    // Kernels with their centres
    output wire m_centre_valid,
    input wire m_centre_ready,
    output wire [`ILL_KERNEL_IDX_W-1:0] m_centre_index,
    output wire [`ILL_SAMPLES_W-1:0] m_centre_z,
    output wire [`ILL_LINES_W-1:0] m_centre_x,
    output wire [`ILL_CENTRE_A_W-1:0] m_centre_a,
    output wire [`ILL_CENTRE_L_W-1:0] m_centre_l,
    output wire m_centre_column_last
);

  localparam FIELD_ADDR_W = $clog2(`ILL_FIELD_DEPTH);
  localparam FIELD_RAMS = BMODE ? 1 : 2;
  localparam DISP_A_W = `ILL_DISP_A_W;
  localparam DISP_L_W = `ILL_DISP_L_W;
  localparam N_W = `ILL_GRID_N_W;

  // Kernel order and position, carried with every read
  localparam INFO_W = `ILL_KERNEL_IDX_W + `ILL_SAMPLES_W + `ILL_LINES_W + 1;

  // Output queue, filled against credits taken when a kernel starts
  localparam CENTRE_DEPTH = 16;
  localparam CENTRE_COUNT_W = $clog2(CENTRE_DEPTH + 1);
  localparam CENTRE_W = INFO_W + `ILL_CENTRE_A_W + `ILL_CENTRE_L_W;

  // Read slots per kernel, three for a new row and six to start a column
  localparam SLOT_W = 3;
  localparam [SLOT_W-1:0] SLOT_FIRST = 3'd0;
  localparam [SLOT_W-1:0] SLOT_ROW_END = 3'd2;
  localparam [SLOT_W-1:0] SLOT_COLUMN_END = 3'd5;
  localparam [SLOT_W-1:0] SLOT_SECOND_ROW = 3'd3;

  // Window columns
  localparam COLUMN_W = 2;
  localparam [COLUMN_W-1:0] COLUMN_LEFT = 2'd0;
  localparam [COLUMN_W-1:0] COLUMN_CENTRE = 2'd1;
  localparam [COLUMN_W-1:0] COLUMN_RIGHT = 2'd2;

  // Centre scaling
  localparam SHIFT_W = 4;
  localparam [SHIFT_W-1:0] SHIFT_UNITY = 4'd8;
  localparam SUM_A_W = DISP_A_W + 1;
  localparam SUM_L_W = DISP_L_W + 1;
  localparam [SUM_L_W-1:0] ROUND_L = 15'd128;

  reg walk_active_reg;
  reg [N_W-1:0] row_reg;
  reg [N_W-1:0] column_reg;
  reg [`ILL_SAMPLES_W-1:0] z_reg;
  reg [`ILL_LINES_W-1:0] x_reg;
  reg [`ILL_KERNEL_IDX_W-1:0] index_reg;
  reg [FIELD_ADDR_W-1:0] base_reg;
  reg [SLOT_W-1:0] slot_reg;
  reg [CENTRE_COUNT_W-1:0] inflight_reg;

  reg read_ce_reg;
  reg [FIELD_ADDR_W-1:0] read_addr_reg;
  reg tag_a_valid_reg;
  reg [COLUMN_W-1:0] tag_a_column_reg;
  reg tag_a_both_reg;
  reg tag_a_last_reg;
  reg [INFO_W-1:0] tag_a_info_reg;
  reg tag_b_valid_reg;
  reg [COLUMN_W-1:0] tag_b_column_reg;
  reg tag_b_both_reg;
  reg tag_b_last_reg;
  reg [INFO_W-1:0] tag_b_info_reg;

  reg [`ILL_FIELD_W-1:0] top_reg[0:2];
  reg [`ILL_FIELD_W-1:0] middle_reg[0:2];
  reg [`ILL_FIELD_W-1:0] bottom_reg[0:2];
  reg snap_valid_reg;
  reg [INFO_W-1:0] snap_info_reg;

  reg scale_valid_reg;
  reg [INFO_W-1:0] scale_info_reg;
  reg [SUM_A_W-1:0] sum_a_reg;
  reg [SUM_L_W-1:0] sum_l_reg;
  reg centre_valid_reg;
  reg [INFO_W-1:0] centre_info_reg;
  reg [`ILL_CENTRE_A_W-1:0] centre_a_reg;
  reg [`ILL_CENTRE_L_W-1:0] centre_l_reg;

  wire [N_W-1:0] rows_last = count_z - 1'b1;
  wire [N_W-1:0] columns_last = count_x - 1'b1;
  wire column_start = (row_reg == {N_W{1'b0}});
  wire row_last = (row_reg == rows_last);
  wire column_last = (column_reg == columns_last);

  wire [CENTRE_COUNT_W-1:0] centre_count;

  // Credits keep the queue from overflowing, so its ready is only checked.
  /* verilator lint_off UNUSEDSIGNAL */
  wire centre_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CENTRE_W-1:0] centre_head;

  // Pace the walk
  wire [SLOT_W-1:0] slot_end = first_level ? SLOT_FIRST : (column_start ? SLOT_COLUMN_END : SLOT_ROW_END);
  wire slot_final = (slot_reg == slot_end);
  wire [CENTRE_COUNT_W:0] credit_used = inflight_reg + centre_count;
  wire credit = (credit_used < CENTRE_DEPTH);
  wire slot_go = walk_active_reg && ((slot_reg != SLOT_FIRST) || credit);
  wire kernel_begin = slot_go && (slot_reg == SLOT_FIRST);
  wire kernel_end = slot_go && slot_final;

  // Address the window row and column
  reg [COLUMN_W-1:0] slot_column;
  reg [N_W-1:0] slot_row;
  reg [FIELD_ADDR_W-1:0] slot_base;
  wire [N_W-1:0] row_below = row_last ? rows_last : row_reg + 1'b1;
  wire [N_W-1:0] row_second = (rows_last == {N_W{1'b0}}) ? {N_W{1'b0}} : {{(N_W - 1) {1'b0}}, 1'b1};
  wire [FIELD_ADDR_W-1:0] column_step = {{(FIELD_ADDR_W - N_W) {1'b0}}, count_z};
  wire [FIELD_ADDR_W-1:0] base_left = (column_reg == {N_W{1'b0}}) ? base_reg : base_reg - column_step;
  wire [FIELD_ADDR_W-1:0] base_right = column_last ? base_reg : base_reg + column_step;
  wire slot_both = column_start && (slot_reg < SLOT_SECOND_ROW);

  always @(*) begin
    case (slot_reg)
      3'd0, 3'd3: slot_column = COLUMN_LEFT;
      3'd1, 3'd4: slot_column = COLUMN_CENTRE;
      default: slot_column = COLUMN_RIGHT;
    endcase
    if (!column_start) begin
      slot_row = row_below;
    end else if (slot_reg < SLOT_SECOND_ROW) begin
      slot_row = {N_W{1'b0}};
    end else begin
      slot_row = row_second;
    end
    case (slot_column)
      COLUMN_LEFT: slot_base = base_left;
      COLUMN_CENTRE: slot_base = base_reg;
      default: slot_base = base_right;
    endcase
  end

  // Walk the grid, depth first
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      walk_active_reg <= 1'b0;
      slot_reg <= SLOT_FIRST;
    end else if (level_start) begin
      walk_active_reg <= 1'b1;
      slot_reg <= SLOT_FIRST;
    end else if (kernel_end) begin
      slot_reg <= SLOT_FIRST;
      if (row_last && column_last) begin
        walk_active_reg <= 1'b0;
      end
    end else if (slot_go) begin
      slot_reg <= slot_reg + 1'b1;
    end
  end

  always @(posedge aclk) begin
    if (level_start) begin
      row_reg <= {N_W{1'b0}};
      column_reg <= {N_W{1'b0}};
      z_reg <= grid_z;
      x_reg <= grid_x;
      index_reg <= {`ILL_KERNEL_IDX_W{1'b0}};
      base_reg <= {FIELD_ADDR_W{1'b0}};
    end else if (kernel_end) begin
      index_reg <= index_reg + 1'b1;
      if (row_last) begin
        row_reg <= {N_W{1'b0}};
        column_reg <= column_reg + 1'b1;
        z_reg <= grid_z;
        x_reg <= x_reg + step_x;
        base_reg <= base_reg + column_step;
      end else begin
        row_reg <= row_reg + 1'b1;
        z_reg   <= z_reg + step_z;
      end
    end
  end

  // Issue reads and tag them
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      read_ce_reg <= 1'b0;
      tag_a_valid_reg <= 1'b0;
      tag_b_valid_reg <= 1'b0;
      snap_valid_reg <= 1'b0;
    end else begin
      read_ce_reg <= slot_go && !first_level;
      tag_a_valid_reg <= slot_go;
      tag_b_valid_reg <= tag_a_valid_reg;
      snap_valid_reg <= tag_b_valid_reg && tag_b_last_reg;
    end
  end

  always @(posedge aclk) begin
    read_addr_reg <= slot_base + {{(FIELD_ADDR_W - N_W) {1'b0}}, slot_row};
    tag_a_column_reg <= slot_column;
    tag_a_both_reg <= slot_both;
    tag_a_last_reg <= slot_final;
    tag_a_info_reg <= {index_reg, z_reg, x_reg, row_last};
    tag_b_column_reg <= tag_a_column_reg;
    tag_b_both_reg <= tag_a_both_reg;
    tag_b_last_reg <= tag_a_last_reg;
    tag_b_info_reg <= tag_a_info_reg;
    snap_info_reg <= tag_b_info_reg;
  end

  // Hold the field RAMs
  wire [`ILL_FIELD_W-1:0] ram_rdata [0:FIELD_RAMS-1];
  wire [`ILL_FIELD_W-1:0] read_data;

  genvar ram;
  generate
    if (FIELD_RAMS == 1) begin : g_one_field
      assign read_data = ram_rdata[0];
    end else begin : g_two_fields
      assign read_data = ram_rdata[read_select];
    end

    for (ram = 0; ram < FIELD_RAMS; ram = ram + 1) begin : g_ram
      wire write_here = field_wr_valid && (field_wr_select == ram);
      wire read_here = read_ce_reg && (read_select == ram);

      ill_ram_sp #(
          .WIDTH(`ILL_FIELD_W),
          .DEPTH(`ILL_FIELD_DEPTH)
      ) u_ram (
          .clk(aclk),
          .ce(write_here || read_here),
          .we(write_here),
          .addr(write_here ? field_wr_addr : read_addr_reg),
          .wdata(field_wr_data),
          .rdata(ram_rdata[ram])
      );
    end
  endgenerate

  // Shift the window one row down after each snapshot. A column start
  // overwrites the top two rows, so its write wins over the shift.
  integer window_column;
  always @(posedge aclk) begin
    if (snap_valid_reg) begin
      for (window_column = 0; window_column < 3; window_column = window_column + 1) begin
        top_reg[window_column] <= middle_reg[window_column];
        middle_reg[window_column] <= bottom_reg[window_column];
      end
    end
    if (tag_b_valid_reg) begin
      if (tag_b_both_reg) begin
        top_reg[tag_b_column_reg] <= read_data;
        middle_reg[tag_b_column_reg] <= read_data;
      end else begin
        bottom_reg[tag_b_column_reg] <= read_data;
      end
    end
  end

  // Take the medians
  wire [9*DISP_A_W-1:0] window_a;
  wire [9*DISP_L_W-1:0] window_l;
  genvar window_cell;
  generate
    for (window_cell = 0; window_cell < 3; window_cell = window_cell + 1) begin : g_window
      assign window_a[(window_cell+0)*DISP_A_W+:DISP_A_W] = top_reg[window_cell][`ILL_FIELD_DISP_A];
      assign window_a[(window_cell+3)*DISP_A_W+:DISP_A_W] = middle_reg[window_cell][`ILL_FIELD_DISP_A];
      assign window_a[(window_cell+6)*DISP_A_W+:DISP_A_W] = bottom_reg[window_cell][`ILL_FIELD_DISP_A];
      assign window_l[(window_cell+0)*DISP_L_W+:DISP_L_W] = top_reg[window_cell][`ILL_FIELD_DISP_L];
      assign window_l[(window_cell+3)*DISP_L_W+:DISP_L_W] = middle_reg[window_cell][`ILL_FIELD_DISP_L];
      assign window_l[(window_cell+6)*DISP_L_W+:DISP_L_W] = bottom_reg[window_cell][`ILL_FIELD_DISP_L];
    end
  endgenerate

  wire median_valid;
  wire [INFO_W-1:0] median_info;
  wire [DISP_A_W-1:0] median_a;
  wire [DISP_L_W-1:0] median_l;

  // The axial network carries the valid and tag for both components.
  /* verilator lint_off UNUSEDSIGNAL */
  wire median_l_valid;
  wire median_l_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  ill_ste_seq_median #(
      .WIDTH(DISP_A_W),
      .TAG_W(INFO_W)
  ) u_median_a (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(flush),
      .in_valid(snap_valid_reg),
      .in_tag(snap_info_reg),
      .in_values(window_a),
      .out_valid(median_valid),
      .out_tag(median_info),
      .out_median(median_a)
  );

  ill_ste_seq_median #(
      .WIDTH(DISP_L_W),
      .TAG_W(1)
  ) u_median_l (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(flush),
      .in_valid(snap_valid_reg),
      .in_tag(1'b0),
      .in_values(window_l),
      .out_valid(median_l_valid),
      .out_tag(median_l_tag),
      .out_median(median_l)
  );

  // Round and scale to the level
  wire [SHIFT_W-1:0] shift_a = SHIFT_UNITY + {{(SHIFT_W - `ILL_DLOG_W) {1'b0}}, level_dlog} - {{(SHIFT_W - `ILL_DLOG_W) {1'b0}}, previous_dlog};
  wire [SUM_A_W-1:0] round_a = {{(SUM_A_W - 1) {1'b0}}, 1'b1} << (shift_a - 1'b1);

  // Centres stay within the centre fields for every legal job, since each
  // level adds at most its search range to the previous field.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_A_W-1:0] shifted_a = $signed(sum_a_reg) >>> shift_a;
  wire [SUM_L_W-1:0] shifted_l = $signed(sum_l_reg) >>> SHIFT_UNITY;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      scale_valid_reg  <= 1'b0;
      centre_valid_reg <= 1'b0;
    end else begin
      scale_valid_reg  <= median_valid;
      centre_valid_reg <= scale_valid_reg;
    end
  end

  always @(posedge aclk) begin
    sum_a_reg <= {median_a[DISP_A_W-1], median_a} + round_a;
    sum_l_reg <= {median_l[DISP_L_W-1], median_l} + ROUND_L;
    scale_info_reg <= median_info;
    centre_info_reg <= scale_info_reg;
    if (first_level) begin
      centre_a_reg <= {`ILL_CENTRE_A_W{1'b0}};
      centre_l_reg <= {`ILL_CENTRE_L_W{1'b0}};
    end else begin
      centre_a_reg <= shifted_a[`ILL_CENTRE_A_W-1:0];
      centre_l_reg <= shifted_l[`ILL_CENTRE_L_W-1:0];
    end
  end

  // Count kernels between their first read and the queue
  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      inflight_reg <= {CENTRE_COUNT_W{1'b0}};
    end else if (kernel_begin && !centre_valid_reg) begin
      inflight_reg <= inflight_reg + 1'b1;
    end else if (centre_valid_reg && !kernel_begin) begin
      inflight_reg <= inflight_reg - 1'b1;
    end
  end

  // Queue the centres
  ill_fifo #(
      .WIDTH(CENTRE_W),
      .DEPTH(CENTRE_DEPTH)
  ) u_centre_fifo (
      .clk(aclk),
      .aresetn(aresetn),
      .flush(flush),
      .s_valid(centre_valid_reg),
      .s_ready(centre_push_ready),
      .s_data({centre_info_reg, centre_a_reg, centre_l_reg}),
      .m_valid(m_centre_valid),
      .m_ready(m_centre_ready),
      .m_data(centre_head),
      .count(centre_count)
  );

  assign {m_centre_index, m_centre_z, m_centre_x, m_centre_column_last, m_centre_a, m_centre_l} = centre_head;

endmodule
