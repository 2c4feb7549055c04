// Sequential restoring divider

module ill_ste_div #(
    parameter NUM_W = 32,
    parameter DEN_W = 16,
    parameter QUO_W = 16,
    parameter BITS_PER_CYCLE = 1
) (
    input wire clk,
    input wire aresetn,
    input wire flush,
    input wire s_valid,
    output wire s_ready,
    input wire [NUM_W-1:0] s_num,
    input wire [DEN_W-1:0] s_den,
    output wire m_valid,
    input wire m_ready,
    output wire [QUO_W-1:0] m_quo,
    output wire [DEN_W-1:0] m_rem,
    output wire m_sat,
    output wire m_zero
);

  // Sizes built
  localparam SUPPORTED_RATE = (BITS_PER_CYCLE == 1) || (BITS_PER_CYCLE == 2);
  localparam SUPPORTED = (QUO_W >= 2) && (DEN_W >= 2) && SUPPORTED_RATE;

  // Numerator bits above the quotient are not divided. They are compared
  // with the denominator once, since a quotient that fits has zeros there.
  localparam EXT_W = (NUM_W > QUO_W) ? NUM_W : QUO_W;
  localparam HIGH_W = EXT_W - QUO_W;
  localparam CMP_W = (HIGH_W > DEN_W) ? HIGH_W : DEN_W;

  // One odd bit is taken in the check cycle when the quotient width is not
  // a multiple of the bits per cycle.
  localparam PRE_BITS = QUO_W % BITS_PER_CYCLE;
  localparam ITERATIONS = QUO_W / BITS_PER_CYCLE;
  localparam STEP_W = (ITERATIONS < 2) ? 1 : $clog2(ITERATIONS + 1);
  localparam [STEP_W-1:0] STEP_COUNT = ITERATIONS[STEP_W-1:0];
  localparam [STEP_W-1:0] STEP_LAST = 1;

  // States
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_CHECK = 2'd1;
  localparam [STATE_W-1:0] ST_ITERATE = 2'd2;
  localparam [STATE_W-1:0] ST_DONE = 2'd3;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [STEP_W-1:0] step_reg;
  reg [STEP_W-1:0] step_next;
  reg s_ready_reg;

  // Low numerator bits, which the quotient bits replace as they shift in
  reg [QUO_W-1:0] num_reg;
  reg [QUO_W-1:0] num_next;
  reg [DEN_W-1:0] den_reg;
  reg [DEN_W-1:0] den_next;
  reg [DEN_W-1:0] rem_reg;
  reg [DEN_W-1:0] rem_next;
  reg sat_reg;
  reg sat_next;
  reg zero_reg;
  reg zero_next;
  reg overflow_reg;
  reg overflow_next;

  reg [EXT_W-1:0] num_extended;
  wire [CMP_W-1:0] accept_high;
  reg [CMP_W-1:0] accept_den_compare;
  reg [DEN_W-1:0] pre_rem;
  reg [QUO_W-1:0] pre_shift;
  reg [DEN_W-1:0] iterate_rem;
  reg [QUO_W-1:0] iterate_shift;
  reg [DEN_W:0] pre_result;
  reg [DEN_W:0] iterate_result;
  integer bit_index;

  // Compare the high numerator bits on accept, so the check cycle reads a
  // flag and the subtractor serves the iterations alone.
  wire accept = s_valid && s_ready_reg;
  wire accept_overflow = (accept_high >= accept_den_compare);

  // One restoring step, returning {quotient bit, remainder}
  function [DEN_W:0] restore_step;
    input [DEN_W-1:0] remainder;
    input numerator_bit;
    input [DEN_W-1:0] divisor;
    reg [DEN_W+1:0] difference;
    begin
      difference = {1'b0, remainder, numerator_bit} - {2'b00, divisor};
      if (difference[DEN_W+1]) begin
        restore_step = {1'b0, remainder[DEN_W-2:0], numerator_bit};
      end else begin
        restore_step = {1'b1, difference[DEN_W-1:0]};
      end
    end
  endfunction

  // Widen the operands
  always @(*) begin
    num_extended = {EXT_W{1'b0}};
    num_extended[NUM_W-1:0] = s_num;
    accept_den_compare = {CMP_W{1'b0}};
    accept_den_compare[DEN_W-1:0] = s_den;
  end

  generate
    if (!SUPPORTED) begin : g_unsupported
      // Only one or two bits per cycle and quotients and denominators of
      // two bits or more are built, so stop elaboration for anything else.
      ill_ste_div_parameters_not_supported u_parameters_not_supported ();
    end

    if (HIGH_W == 0) begin : g_no_high
      assign accept_high = {CMP_W{1'b0}};
    end else if (HIGH_W == CMP_W) begin : g_high
      assign accept_high = num_extended[EXT_W-1:QUO_W];
    end else begin : g_high_padded
      assign accept_high = {{(CMP_W - HIGH_W) {1'b0}}, num_extended[EXT_W-1:QUO_W]};
    end
  endgenerate

  // Take the odd bit in the check cycle. The remainder register already
  // holds the high numerator bits, loaded on accept, so the subtractor reads
  // the same register in every state.
  always @(*) begin
    pre_rem = rem_reg;
    pre_shift = num_reg;
    pre_result = restore_step(pre_rem, pre_shift[QUO_W-1], den_reg);
    if (PRE_BITS != 0) begin
      pre_rem   = pre_result[DEN_W-1:0];
      pre_shift = {pre_shift[QUO_W-2:0], pre_result[DEN_W]};
    end
  end

  // Take BITS_PER_CYCLE bits, one subtract each
  always @(*) begin
    iterate_rem   = rem_reg;
    iterate_shift = num_reg;
    for (bit_index = 0; bit_index < BITS_PER_CYCLE; bit_index = bit_index + 1) begin
      iterate_result = restore_step(iterate_rem, iterate_shift[QUO_W-1], den_reg);
      iterate_rem = iterate_result[DEN_W-1:0];
      iterate_shift = {iterate_shift[QUO_W-2:0], iterate_result[DEN_W]};
    end
  end

  // Sequence one division. Operands offered in a flush cycle are dropped.
  always @(*) begin
    state_next = state_reg;
    step_next = step_reg;
    num_next = num_reg;
    den_next = den_reg;
    rem_next = rem_reg;
    sat_next = sat_reg;
    zero_next = zero_reg;
    overflow_next = overflow_reg;
    case (state_reg)
      ST_IDLE: begin
        if (accept) begin
          state_next = ST_CHECK;
          num_next = num_extended[QUO_W-1:0];
          den_next = s_den;
          rem_next = accept_high[DEN_W-1:0];
          overflow_next = accept_overflow;
        end
      end
      ST_CHECK: begin
        sat_next  = overflow_reg;
        zero_next = (den_reg == {DEN_W{1'b0}});
        step_next = STEP_COUNT;
        if (overflow_reg) begin
          state_next = ST_DONE;
          num_next   = {QUO_W{1'b1}};
          rem_next   = {DEN_W{1'b0}};
        end else begin
          state_next = (ITERATIONS == 0) ? ST_DONE : ST_ITERATE;
          num_next   = pre_shift;
          rem_next   = pre_rem;
        end
      end
      ST_ITERATE: begin
        step_next = step_reg - 1'b1;
        num_next  = iterate_shift;
        rem_next  = iterate_rem;
        if (step_reg == STEP_LAST) begin
          state_next = ST_DONE;
        end
      end
      default: begin
        if (m_ready) begin
          state_next = ST_IDLE;
        end
      end
    endcase
    if (flush) begin
      state_next = ST_IDLE;
    end
  end

  // Control state
  always @(posedge clk) begin
    if (!aresetn) begin
      state_reg <= ST_IDLE;
      step_reg <= {STEP_W{1'b0}};
      s_ready_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      step_reg <= step_next;
      s_ready_reg <= (state_next == ST_IDLE);
    end
  end

  // Operands and result
  always @(posedge clk) begin
    num_reg <= num_next;
    den_reg <= den_next;
    rem_reg <= rem_next;
    sat_reg <= sat_next;
    zero_reg <= zero_next;
    overflow_reg <= overflow_next;
  end

  assign s_ready = s_ready_reg;
  assign m_valid = (state_reg == ST_DONE);
  assign m_quo   = num_reg;
  assign m_rem   = rem_reg;
  assign m_sat   = sat_reg;
  assign m_zero  = zero_reg;

endmodule
