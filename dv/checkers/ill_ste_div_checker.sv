// Divider checker

module ill_ste_div_checker #(
    parameter int NUM_W = 32,
    parameter int DEN_W = 16,
    parameter int QUO_W = 16,
    parameter int BITS_PER_CYCLE = 1
) (
    input logic clk,
    input logic aresetn,
    input logic flush,
    input logic s_valid,
    input logic s_ready,
    input logic [NUM_W-1:0] s_num,
    input logic [DEN_W-1:0] s_den,
    input logic m_valid,
    input logic m_ready,
    input logic [QUO_W-1:0] m_quo,
    input logic [DEN_W-1:0] m_rem,
    input logic m_sat,
    input logic m_zero
);

  localparam int PRODUCT_W = NUM_W + DEN_W + QUO_W + 1;
  localparam int LATENCY = QUO_W / BITS_PER_CYCLE + 2;
  localparam int SAT_LATENCY = 2;

  logic accept;
  logic [QUO_W+DEN_W+1:0] result;
  logic [NUM_W-1:0] num_reg;
  logic [DEN_W-1:0] den_reg;
  int cycles_reg;
  logic [PRODUCT_W-1:0] rebuilt;
  logic [PRODUCT_W-1:0] num_wide;
  logic [PRODUCT_W-1:0] limit_wide;

  assign accept = s_valid && s_ready;
  assign result = {m_quo, m_rem, m_sat, m_zero};

  // Capture the accepted operands
  always_ff @(posedge clk) begin
    if (accept && !flush) begin
      num_reg <= s_num;
      den_reg <= s_den;
    end
  end

  // Count cycles since the accept
  always_ff @(posedge clk) begin
    if (!aresetn || flush || accept) begin
      cycles_reg <= 1;
    end else begin
      cycles_reg <= cycles_reg + 1;
    end
  end

  // Rebuild the numerator from the result
  always_comb begin
    rebuilt = PRODUCT_W'(m_quo) * PRODUCT_W'(den_reg) + PRODUCT_W'(m_rem);
    num_wide = PRODUCT_W'(num_reg);
    limit_wide = PRODUCT_W'(den_reg) << QUO_W;
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!aresetn);

  // One division in flight
  single_division :
  assert property (!(s_ready && m_valid))
  else $error("%m: ready while a result is waiting");

  // Output handshake
  ill_handshake_checker #(
      .DATA_W(QUO_W + DEN_W + 2)
  ) u_result_handshake (
      .aclk(clk),
      .aresetn(aresetn),
      .flush(flush),
      .valid(m_valid),
      .ready(m_ready),
      .data(result)
  );

  // Result
  quotient_exact :
  assert property (m_valid && !m_sat |-> (rebuilt == num_wide) && (m_rem < den_reg))
  else $error("%m: %0d / %0d gave quotient %0d remainder %0d", num_reg, den_reg, m_quo, m_rem);

  saturated_only_on_overflow :
  assert property (m_valid && m_sat |-> (num_wide >= limit_wide) && (m_quo == '1) && (m_rem == '0))
  else $error("%m: %0d / %0d saturated with quotient %0d", num_reg, den_reg, m_quo);

  zero_flag :
  assert property (m_valid |-> (m_zero == (den_reg == '0)) && (!m_zero || m_sat))
  else $error("%m: zero flag %0d for denominator %0d", m_zero, den_reg);

  // Latency
  latency :
  assert property (m_valid && !$past(m_valid) |-> cycles_reg == (m_sat ? SAT_LATENCY : LATENCY))
  else $error("%m: result after %0d cycles", $sampled(cycles_reg));

endmodule
