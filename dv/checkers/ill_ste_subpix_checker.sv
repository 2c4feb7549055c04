// Sub-sample interpolator checker

`include "ill_ste_defs.vh"

module ill_ste_subpix_checker (
    input logic clk,
    input logic aresetn,
    input logic flush,
    input logic s_peak_valid,
    input logic s_peak_ready,
    input logic [`ILL_PK_W-1:0] s_peak_data,
    input logic m_result_valid,
    input logic m_result_ready,
    input logic [`ILL_KR_W-1:0] m_result_data
);

  localparam int DEPTH = 8;
  localparam int SLOT_W = $clog2(DEPTH);
  localparam int FRAC = 256;
  localparam int OFFSET_MIN = -127;
  localparam int OFFSET_MAX = 128;
  localparam int DISP_A_MAX = (1 << (`ILL_DISP_A_W - 1)) - 1;
  localparam int DISP_L_MAX = (1 << (`ILL_DISP_L_W - 1)) - 1;

  logic peak_accept;
  logic result_pop;
  logic [`ILL_PK_W-1:0] peak_reg[DEPTH];
  logic [SLOT_W-1:0] write_reg;
  logic [SLOT_W-1:0] read_reg;
  int count_reg;
  logic [`ILL_PK_W-1:0] head;
  int base_a;
  int base_l;
  int offset_a;
  int offset_l;
  logic inside_a;
  logic inside_l;
  int curvature_a;
  int curvature_l;

  assign peak_accept = s_peak_valid && s_peak_ready;
  assign result_pop = m_result_valid && m_result_ready;
  assign head = peak_reg[read_reg];

  // Queue every peak result taken
  always_ff @(posedge clk) begin
    if (!aresetn || flush) begin
      write_reg <= '0;
      read_reg  <= '0;
      count_reg <= 0;
    end else begin
      if (peak_accept) begin
        peak_reg[write_reg] <= s_peak_data;
        write_reg <= write_reg + 1'b1;
      end
      if (result_pop) begin
        read_reg <= read_reg + 1'b1;
      end
      count_reg <= count_reg + int'(peak_accept) - int'(result_pop);
    end
  end

  // Split the displacement into centre plus lag and offset
  always_comb begin
    base_a = (int'($signed(head[`ILL_PK_CENTRE_A])) + int'($signed(head[`ILL_PK_LAG_A]))) * FRAC;
    base_l = (int'($signed(head[`ILL_PK_CENTRE_L])) + int'($signed(head[`ILL_PK_LAG_L]))) * FRAC;
    offset_a = int'($signed(m_result_data[`ILL_KR_DISP_A])) - base_a;
    offset_l = int'($signed(m_result_data[`ILL_KR_DISP_L])) - base_l;
    inside_a = (base_a + OFFSET_MAX <= DISP_A_MAX) && (base_a + OFFSET_MIN >= -DISP_A_MAX);
    inside_l = (base_l + OFFSET_MAX <= DISP_L_MAX) && (base_l + OFFSET_MIN >= -DISP_L_MAX);
    curvature_a = int'($signed(head[`ILL_PK_AX_MINUS])) + int'($signed(head[`ILL_PK_AX_PLUS])) -
        2 * int'($signed(head[`ILL_PK_NCC]));
    curvature_l = int'($signed(head[`ILL_PK_LAT_MINUS])) + int'($signed(head[`ILL_PK_LAT_PLUS])) -
        2 * int'($signed(head[`ILL_PK_NCC]));
  end

  default clocking @(posedge clk);
  endclocking

  // Reset
  ready_low_in_reset :
  assert property (@(posedge clk) !aresetn |-> !s_peak_ready)
  else $error("%m: peak ready during reset");

  default disable iff (!aresetn);

  // Output handshake
  ill_handshake_checker #(
      .DATA_W(`ILL_KR_W)
  ) u_result_handshake (
      .aclk(clk),
      .aresetn(aresetn),
      .flush(flush),
      .valid(m_result_valid),
      .ready(m_result_ready),
      .data(m_result_data)
  );

  occupancy :
  assert property ((count_reg >= 0) && (count_reg <= DEPTH))
  else $error("%m: %0d kernels in flight", $sampled(count_reg));

  // Results follow their peaks
  result_in_order :
  assert property (result_pop |-> (count_reg > 0) && (m_result_data[`ILL_KR_INDEX] == head[`ILL_PK_INDEX]))
  else $error("%m: result for kernel %0d out of order", $sampled(m_result_data[`ILL_KR_INDEX]));

  fields_passed :
  assert property (result_pop |-> (m_result_data[`ILL_KR_NCC] == head[`ILL_PK_NCC]) &&
      (m_result_data[`ILL_KR_ZERO] == head[`ILL_PK_ZERO]) && (m_result_data[`ILL_KR_EDGE] == head[`ILL_PK_EDGE]))
  else $error("%m: NCC or flags changed for kernel %0d", $sampled(m_result_data[`ILL_KR_INDEX]));

  axial_offset_range :
  assert property (result_pop && inside_a |-> (offset_a >= OFFSET_MIN) && (offset_a <= OFFSET_MAX) &&
      (head[`ILL_PK_FIT_AX] || (offset_a == 0)))
  else
    $error(
        "%m: axial offset %0d for kernel %0d",
        $sampled(
            offset_a
        ),
        $sampled(
            m_result_data[`ILL_KR_INDEX]
        )
    );

  lateral_offset_range :
  assert property (result_pop && inside_l |-> (offset_l >= OFFSET_MIN) && (offset_l <= OFFSET_MAX) &&
      (head[`ILL_PK_FIT_LAT] || (offset_l == 0)))
  else
    $error(
        "%m: lateral offset %0d for kernel %0d",
        $sampled(
            offset_l
        ),
        $sampled(
            m_result_data[`ILL_KR_INDEX]
        )
    );

  flat_fit_centred :
  assert property (result_pop && inside_a && inside_l |-> ((curvature_a < 0) || (offset_a == 0)) &&
      ((curvature_l < 0) || (offset_l == 0)))
  else
    $error(
        "%m: offset from a flat or upward fit for kernel %0d",
        $sampled(
            m_result_data[`ILL_KR_INDEX]
        )
    );

endmodule
