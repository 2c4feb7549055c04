// Common cell testbench

// Random valid/ready traffic through a FIFO or skid buffer
module tb_common_stream_test #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter bit USE_SKID = 1'b0
) (
    input  logic clk,
    input  logic aresetn,
    input  logic traffic,
    output int   errors,
    output int   transfers,
    output int   leftover
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int PHASE_CYCLES = 300;
  localparam int REPORT_LIMIT = 10;
  localparam int FLUSH_PER_MILLE = 2;
  localparam int FULL_RATE_EVERY = 5;
  localparam int FULL_RATE_WARMUP = 3;

  logic flush;
  logic s_valid;
  logic s_ready;
  logic [WIDTH-1:0] s_data;
  logic m_valid;
  logic m_ready;
  logic [WIDTH-1:0] m_data;
  logic [COUNT_W-1:0] count;

  logic [WIDTH-1:0] model[$];
  logic [WIDTH-1:0] expected;
  int valid_percent;
  int ready_percent;
  int phase_count;
  int phase_index;
  int full_rate_cycles;
  bit both_moved;

  if (USE_SKID) begin : g_skid
    ill_skid #(
        .WIDTH(WIDTH)
    ) u_dut (
        .clk(clk),
        .aresetn(aresetn),
        .flush(flush),
        .s_valid(s_valid),
        .s_ready(s_ready),
        .s_data(s_data),
        .m_valid(m_valid),
        .m_ready(m_ready),
        .m_data(m_data)
    );
    assign count = '0;
  end else begin : g_fifo
    ill_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk(clk),
        .aresetn(aresetn),
        .flush(flush),
        .s_valid(s_valid),
        .s_ready(s_ready),
        .s_data(s_data),
        .m_valid(m_valid),
        .m_ready(m_ready),
        .m_data(m_data),
        .count(count)
    );
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [((WIDTH+31)/32)*32-1:0] wide;
    for (int i = 0; i < (WIDTH + 31) / 32; i++) begin
      wide[i*32+:32] = $urandom;
    end
    return wide[WIDTH-1:0];
  endfunction

  function automatic int pick_percent();
    int choice = $urandom_range(0, 4);
    case (choice)
      0: return 5;
      1: return 30;
      2: return 60;
      3: return 90;
      default: return 100;
    endcase
  endfunction

  task automatic report(input string message);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("ERROR %m: %s", message);
    end
  endtask

  initial begin
    errors = 0;
    transfers = 0;
    leftover = 0;
    valid_percent = 50;
    ready_percent = 50;
    phase_count = 0;
    phase_index = 0;
    full_rate_cycles = 0;
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      // Offer words during reset, none of which may come out
      model.delete();
      full_rate_cycles = 0;
      flush   <= 1'b0;
      s_valid <= 1'($urandom_range(0, 1));
      s_data  <= random_word();
      m_ready <= 1'($urandom_range(0, 1));
    end else begin
      // Check the count before this cycle's transfers
      if (!USE_SKID && (int'(count) != model.size())) begin
        report($sformatf("count %0d, model holds %0d", count, model.size()));
      end

      // Score the pop
      if (m_valid && m_ready) begin
        transfers++;
        if (model.size() == 0) begin
          report("pop with nothing pushed");
        end else begin
          expected = model.pop_front();
          if (m_data !== expected) begin
            report($sformatf("popped %h, expected %h", m_data, expected));
          end
        end
      end

      // Record the push, which a flush discards
      if (s_valid && s_ready && !flush) begin
        model.push_back(s_data);
      end
      if (flush) begin
        model.delete();
      end

      // Expect a push and a pop every cycle once both sides run flat out
      if (traffic && (valid_percent == 100) && (ready_percent == 100) && !flush) begin
        full_rate_cycles++;
      end else begin
        full_rate_cycles = 0;
      end
      both_moved = s_valid && s_ready && m_valid && m_ready;
      if ((full_rate_cycles > FULL_RATE_WARMUP) && !both_moved) begin
        report($sformatf("missed a transfer at full rate with count %0d", count));
      end

      // Change the traffic mix now and then, running every fifth phase at
      // full rate after a phase that fills the queue
      phase_count++;
      if (phase_count == PHASE_CYCLES) begin
        phase_count = 0;
        phase_index++;
        case (phase_index % FULL_RATE_EVERY)
          0: begin
            valid_percent = 100;
            ready_percent = 100;
          end
          FULL_RATE_EVERY - 1: begin
            valid_percent = 100;
            ready_percent = 5;
          end
          default: begin
            valid_percent = pick_percent();
            ready_percent = pick_percent();
          end
        endcase
      end

      // Drive the next cycle, holding an offered word until it is taken
      if (!s_valid || s_ready) begin
        s_valid <= traffic && ($urandom_range(0, 99) < valid_percent);
        s_data  <= random_word();
      end
      m_ready <= !traffic || ($urandom_range(0, 99) < ready_percent);
      flush   <= traffic && ($urandom_range(0, 999) < FLUSH_PER_MILLE);
    end
    leftover <= model.size();
  end

endmodule

// Random reads and writes of a single-port RAM
module tb_common_ram_sp_test #(
    parameter int WIDTH = 16,
    parameter int DEPTH = 64
) (
    input  logic clk,
    input  logic traffic,
    output int   errors,
    output int   transfers,
    output int   leftover
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int HOT_WORDS = 64;
  localparam int PHASE_CYCLES = 500;
  localparam int REPORT_LIMIT = 10;

  logic ce;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;
  int hot_base;
  int phase_count;

  ill_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk(clk),
      .ce(ce),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [((WIDTH+31)/32)*32-1:0] wide;
    for (int i = 0; i < (WIDTH + 31) / 32; i++) begin
      wide[i*32+:32] = $urandom;
    end
    return wide[WIDTH-1:0];
  endfunction

  // Mostly a window that straddles a 64-word boundary, sometimes anywhere
  function automatic logic [ADDR_W-1:0] random_address();
    if ($urandom_range(0, 3) == 0) begin
      return ADDR_W'($urandom_range(0, DEPTH - 1));
    end
    return ADDR_W'((hot_base + int'($urandom_range(0, HOT_WORDS - 1))) % DEPTH);
  endfunction

  initial begin
    errors = 0;
    transfers = 0;
    leftover = 0;
    expected_known = 1'b0;
    hot_base = DEPTH - HOT_WORDS / 2;
    phase_count = 0;
    ce = 1'b0;
    we = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      written[i] = 1'b0;
    end
  end

  always @(posedge clk) begin
    // Check the held read data
    if (expected_known) begin
      if (rdata !== expected) begin
        errors++;
        if (errors <= REPORT_LIMIT) begin
          $display("ERROR %m: read %h, expected %h", rdata, expected);
        end
      end
    end

    // Apply this cycle's access to the model
    if (ce && we) begin
      model[addr]   = wdata;
      written[addr] = 1'b1;
    end else if (ce) begin
      expected = model[addr];
      expected_known = written[addr];
      transfers++;
    end

    // Move the hot window now and then
    phase_count++;
    if (phase_count == PHASE_CYCLES) begin
      phase_count = 0;
      if ($urandom_range(0, 1) == 0) begin
        hot_base = int'($urandom_range(0, DEPTH - 1));
      end else begin
        hot_base = (int'($urandom_range(0, DEPTH / 64 - 1)) * 64 + DEPTH - HOT_WORDS / 2) % DEPTH;
      end
    end

    // Drive the next access
    ce <= traffic && ($urandom_range(0, 99) < 80);
    we <= ($urandom_range(0, 1) == 0);
    addr <= random_address();
    wdata <= random_word();
  end

endmodule

// Random reads and writes of a one-read one-write RAM
module tb_common_ram_1r1w_test #(
    parameter int WIDTH = 16,
    parameter int DEPTH = 64
) (
    input  logic clk,
    input  logic traffic,
    output int   errors,
    output int   transfers,
    output int   leftover
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int HOT_WORDS = 64;
  localparam int PHASE_CYCLES = 500;
  localparam int REPORT_LIMIT = 10;

  logic we;
  logic [ADDR_W-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic re;
  logic [ADDR_W-1:0] raddr;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;
  int hot_base;
  int phase_count;
  logic [ADDR_W-1:0] next_waddr;

  ill_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk(clk),
      .we(we),
      .waddr(waddr),
      .wdata(wdata),
      .re(re),
      .raddr(raddr),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [((WIDTH+31)/32)*32-1:0] wide;
    for (int i = 0; i < (WIDTH + 31) / 32; i++) begin
      wide[i*32+:32] = $urandom;
    end
    return wide[WIDTH-1:0];
  endfunction

  function automatic logic [ADDR_W-1:0] random_address();
    if ($urandom_range(0, 3) == 0) begin
      return ADDR_W'($urandom_range(0, DEPTH - 1));
    end
    return ADDR_W'((hot_base + int'($urandom_range(0, HOT_WORDS - 1))) % DEPTH);
  endfunction

  initial begin
    errors = 0;
    transfers = 0;
    leftover = 0;
    expected_known = 1'b0;
    hot_base = DEPTH - HOT_WORDS / 2;
    phase_count = 0;
    we = 1'b0;
    re = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      written[i] = 1'b0;
    end
  end

  always @(posedge clk) begin
    // Check the held read data
    if (expected_known) begin
      if (rdata !== expected) begin
        errors++;
        if (errors <= REPORT_LIMIT) begin
          $display("ERROR %m: read %h, expected %h", rdata, expected);
        end
      end
    end

    // Read before write, so a same-address read sees the old word
    if (re) begin
      expected = model[raddr];
      expected_known = written[raddr];
      transfers++;
    end
    if (we) begin
      model[waddr]   = wdata;
      written[waddr] = 1'b1;
    end

    // Move the hot window now and then
    phase_count++;
    if (phase_count == PHASE_CYCLES) begin
      phase_count = 0;
      if ($urandom_range(0, 1) == 0) begin
        hot_base = int'($urandom_range(0, DEPTH - 1));
      end else begin
        hot_base = (int'($urandom_range(0, DEPTH / 64 - 1)) * 64 + DEPTH - HOT_WORDS / 2) % DEPTH;
      end
    end

    // Drive the next access, sometimes reading the word being written
    next_waddr = random_address();
    we <= traffic && ($urandom_range(0, 99) < 60);
    waddr <= next_waddr;
    wdata <= random_word();
    re <= traffic && ($urandom_range(0, 99) < 60);
    raddr <= ($urandom_range(0, 9) == 0) ? next_waddr : random_address();
  end

endmodule

// Random divisions with backpressure and flush
module tb_common_div_test #(
    parameter int NUM_W = 24,
    parameter int DEN_W = 16,
    parameter int QUO_W = 10,
    parameter int BITS_PER_CYCLE = 1
) (
    input  logic clk,
    input  logic aresetn,
    input  logic traffic,
    output int   errors,
    output int   transfers,
    output int   leftover
);

  localparam int WIDE_W = 128;
  localparam int LATENCY = QUO_W / BITS_PER_CYCLE + 2;
  localparam int SAT_LATENCY = 2;
  localparam int PHASE_CYCLES = 300;
  localparam int REPORT_LIMIT = 10;
  localparam int FLUSH_PER_MILLE = 2;

  typedef struct {
    logic [NUM_W-1:0] num;
    logic [DEN_W-1:0] den;
    logic [QUO_W-1:0] quo;
    logic [DEN_W-1:0] rem;
    logic sat;
    logic zero;
    int accept_cycle;
  } result_t;

  logic flush;
  logic s_valid;
  logic s_ready;
  logic [NUM_W-1:0] s_num;
  logic [DEN_W-1:0] s_den;
  logic m_valid;
  logic m_ready;
  logic [QUO_W-1:0] m_quo;
  logic [DEN_W-1:0] m_rem;
  logic m_sat;
  logic m_zero;

  result_t model[$];
  result_t expected;
  string actual_text;
  string expected_text;
  int cycle;
  int valid_cycle;
  int latency;
  int valid_percent;
  int ready_percent;
  int phase_count;
  logic m_valid_last;

  ill_ste_div #(
      .NUM_W(NUM_W),
      .DEN_W(DEN_W),
      .QUO_W(QUO_W),
      .BITS_PER_CYCLE(BITS_PER_CYCLE)
  ) u_dut (
      .clk(clk),
      .aresetn(aresetn),
      .flush(flush),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_num(s_num),
      .s_den(s_den),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_quo(m_quo),
      .m_rem(m_rem),
      .m_sat(m_sat),
      .m_zero(m_zero)
  );

  function automatic logic [WIDE_W-1:0] random_wide(input int width);
    logic [WIDE_W-1:0] value;
    value = {$urandom, $urandom, $urandom, $urandom};
    value = value >> (WIDE_W - width);
    return value >> $urandom_range(0, width - 1);
  endfunction

  // Reference result
  function automatic result_t divide(input logic [NUM_W-1:0] num, input logic [DEN_W-1:0] den);
    result_t result;
    logic [WIDE_W-1:0] quotient;
    logic [WIDE_W-1:0] remainder;
    result.num = num;
    result.den = den;
    result.zero = (den == '0);
    result.accept_cycle = 0;
    if (result.zero) begin
      quotient  = '1;
      remainder = '0;
    end else begin
      quotient  = WIDE_W'(num) / WIDE_W'(den);
      remainder = WIDE_W'(num) % WIDE_W'(den);
    end
    result.sat = result.zero || (quotient >= (WIDE_W'(1) << QUO_W));
    result.quo = result.sat ? '1 : quotient[QUO_W-1:0];
    result.rem = result.sat ? '0 : remainder[DEN_W-1:0];
    return result;
  endfunction

  function automatic string describe(input logic [QUO_W-1:0] quo, input logic [DEN_W-1:0] rem,
                                     input logic sat, input logic zero);
    return $sformatf("quo %0d rem %0d sat %0b zero %0b", quo, rem, sat, zero);
  endfunction

  function automatic int pick_percent();
    int choice = $urandom_range(0, 3);
    case (choice)
      0: return 10;
      1: return 50;
      2: return 90;
      default: return 100;
    endcase
  endfunction

  task automatic report(input string message);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("ERROR %m: %s", message);
    end
  endtask

  // Draw operands, with zero, small and near-overflow denominators
  task automatic draw_operands();
    logic [DEN_W-1:0] den;
    logic [WIDE_W-1:0] limit;
    int den_choice = $urandom_range(0, 9);
    int num_choice = $urandom_range(0, 5);
    case (den_choice)
      0: den = '0;
      1, 2: den = DEN_W'($urandom_range(1, 15));
      default: den = DEN_W'(random_wide(DEN_W));
    endcase
    s_den <= den;
    limit = WIDE_W'(den) << QUO_W;
    case (num_choice)
      0: s_num <= NUM_W'(limit - WIDE_W'($urandom_range(0, 1)));
      1: s_num <= NUM_W'(limit + WIDE_W'($urandom_range(0, 1)));
      default: s_num <= NUM_W'(random_wide(NUM_W));
    endcase
  endtask

  initial begin
    errors = 0;
    transfers = 0;
    leftover = 0;
    cycle = 0;
    valid_cycle = 0;
    valid_percent = 50;
    ready_percent = 50;
    phase_count = 0;
    m_valid_last = 1'b0;
  end

  always @(posedge clk) begin
    cycle++;
    if (!aresetn) begin
      model.delete();
      flush   <= 1'b0;
      s_valid <= 1'($urandom_range(0, 1));
      draw_operands();
      m_ready <= 1'($urandom_range(0, 1));
    end else begin
      // Note when the result appeared
      if (m_valid && !m_valid_last) begin
        valid_cycle = cycle;
      end

      // Score the result
      if (m_valid && m_ready) begin
        transfers++;
        if (model.size() == 0) begin
          report("result with no division started");
        end else begin
          expected = model.pop_front();
          latency = valid_cycle - expected.accept_cycle;
          actual_text = describe(m_quo, m_rem, m_sat, m_zero);
          expected_text = describe(expected.quo, expected.rem, expected.sat, expected.zero);
          if (actual_text != expected_text) begin
            report($sformatf(
                   "%0d / %0d gave %s, expected %s",
                   expected.num,
                   expected.den,
                   actual_text,
                   expected_text
                   ));
          end
          if (latency != (expected.sat ? SAT_LATENCY : LATENCY)) begin
            report($sformatf("%0d / %0d took %0d cycles", expected.num, expected.den, latency));
          end
        end
      end

      // Record the accepted division, which a flush discards
      if (s_valid && s_ready && !flush) begin
        expected = divide(s_num, s_den);
        expected.accept_cycle = cycle;
        model.push_back(expected);
      end
      if (flush) begin
        model.delete();
      end

      // Change the traffic mix now and then
      phase_count++;
      if (phase_count == PHASE_CYCLES) begin
        phase_count   = 0;
        valid_percent = pick_percent();
        ready_percent = pick_percent();
      end

      // Drive the next cycle, holding offered operands until taken
      if (!s_valid || s_ready) begin
        s_valid <= traffic && ($urandom_range(0, 99) < valid_percent);
        draw_operands();
      end
      m_ready <= !traffic || ($urandom_range(0, 99) < ready_percent);
      flush   <= traffic && ($urandom_range(0, 999) < FLUSH_PER_MILLE);
    end
    m_valid_last <= m_valid && aresetn;
    leftover <= model.size();
  end

endmodule

module tb_common;

  localparam real HALF_PERIOD = 1.39;
  localparam int RESET_CYCLES = 5;
  localparam int FIRST_TRAFFIC_CYCLES = 12000;
  localparam int SECOND_TRAFFIC_CYCLES = 12000;
  localparam int MID_RESET_CYCLES = 3;
  localparam int DRAIN_CYCLES = 2000;
  localparam int MIN_TRANSFERS = 1000;

  logic clk;
  logic aresetn;
  logic traffic;
  int   passed;
  int   failed;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // Results of each test
  int fifo_4x8_errors, fifo_4x8_transfers, fifo_4x8_leftover;
  int fifo_2x16_errors, fifo_2x16_transfers, fifo_2x16_leftover;
  int fifo_64x108_errors, fifo_64x108_transfers, fifo_64x108_leftover;
  int fifo_256x40_errors, fifo_256x40_transfers, fifo_256x40_leftover;
  int skid_16_errors, skid_16_transfers, skid_16_leftover;
  int skid_1_errors, skid_1_transfers, skid_1_leftover;
  int sp_flops_errors, sp_flops_transfers, sp_flops_leftover;
  int sp_2048x39_errors, sp_2048x39_transfers, sp_2048x39_leftover;
  int sp_256x256_errors, sp_256x256_transfers, sp_256x256_leftover;
  int sp_64x256_errors, sp_64x256_transfers, sp_64x256_leftover;
  int rf_flops_errors, rf_flops_transfers, rf_flops_leftover;
  int rf_128x64_errors, rf_128x64_transfers, rf_128x64_leftover;
  int rf_64x64_errors, rf_64x64_transfers, rf_64x64_leftover;
  int div_a_errors, div_a_transfers, div_a_leftover;
  int div_b_errors, div_b_transfers, div_b_leftover;
  int div_c_errors, div_c_transfers, div_c_leftover;
  int div_d_errors, div_d_transfers, div_d_leftover;
  int div_e_errors, div_e_transfers, div_e_leftover;

  // FIFOs in flops and in register file tiles
  tb_common_stream_test #(
      .WIDTH(8),
      .DEPTH(4)
  ) u_fifo_4x8 (
      .clk(clk),
      .aresetn(aresetn),
      .traffic(traffic),
      .errors(fifo_4x8_errors),
      .transfers(fifo_4x8_transfers),
      .leftover(fifo_4x8_leftover)
  );

  tb_common_stream_test #(
      .WIDTH(16),
      .DEPTH(2)
  ) u_fifo_2x16 (
      .clk(clk),
      .aresetn(aresetn),
      .traffic(traffic),
      .errors(fifo_2x16_errors),
      .transfers(fifo_2x16_transfers),
      .leftover(fifo_2x16_leftover)
  );

  tb_common_stream_test #(
      .WIDTH(108),
      .DEPTH(64)
  ) u_fifo_64x108 (
      .clk(clk),
      .aresetn(aresetn),
      .traffic(traffic),
      .errors(fifo_64x108_errors),
      .transfers(fifo_64x108_transfers),
      .leftover(fifo_64x108_leftover)
  );

  tb_common_stream_test #(
      .WIDTH(40),
      .DEPTH(256)
  ) u_fifo_256x40 (
      .clk(clk),
      .aresetn(aresetn),
      .traffic(traffic),
      .errors(fifo_256x40_errors),
      .transfers(fifo_256x40_transfers),
      .leftover(fifo_256x40_leftover)
  );

  // Skid buffers
  tb_common_stream_test #(
      .WIDTH(16),
      .USE_SKID(1'b1)
  ) u_skid_16 (
      .clk(clk),
      .aresetn(aresetn),
      .traffic(traffic),
      .errors(skid_16_errors),
      .transfers(skid_16_transfers),
      .leftover(skid_16_leftover)
  );

  tb_common_stream_test #(
      .WIDTH(1),
      .USE_SKID(1'b1)
  ) u_skid_1 (
      .clk(clk),
      .aresetn(aresetn),
      .traffic(traffic),
      .errors(skid_1_errors),
      .transfers(skid_1_transfers),
      .leftover(skid_1_leftover)
  );

  // Single-port RAMs, one of each storage kind
  tb_common_ram_sp_test #(
      .WIDTH(16),
      .DEPTH(64)
  ) u_sp_flops (
      .clk(clk),
      .traffic(traffic),
      .errors(sp_flops_errors),
      .transfers(sp_flops_transfers),
      .leftover(sp_flops_leftover)
  );

  tb_common_ram_sp_test #(
      .WIDTH(34),
      .DEPTH(4096)
  ) u_sp_2048x39 (
      .clk(clk),
      .traffic(traffic),
      .errors(sp_2048x39_errors),
      .transfers(sp_2048x39_transfers),
      .leftover(sp_2048x39_leftover)
  );

  tb_common_ram_sp_test #(
      .WIDTH(300),
      .DEPTH(512)
  ) u_sp_256x256 (
      .clk(clk),
      .traffic(traffic),
      .errors(sp_256x256_errors),
      .transfers(sp_256x256_transfers),
      .leftover(sp_256x256_leftover)
  );

  tb_common_ram_sp_test #(
      .WIDTH(100),
      .DEPTH(64)
  ) u_sp_64x256 (
      .clk(clk),
      .traffic(traffic),
      .errors(sp_64x256_errors),
      .transfers(sp_64x256_transfers),
      .leftover(sp_64x256_leftover)
  );

  // One-read one-write RAMs, one of each storage kind
  tb_common_ram_1r1w_test #(
      .WIDTH(8),
      .DEPTH(32)
  ) u_rf_flops (
      .clk(clk),
      .traffic(traffic),
      .errors(rf_flops_errors),
      .transfers(rf_flops_transfers),
      .leftover(rf_flops_leftover)
  );

  tb_common_ram_1r1w_test #(
      .WIDTH(70),
      .DEPTH(256)
  ) u_rf_128x64 (
      .clk(clk),
      .traffic(traffic),
      .errors(rf_128x64_errors),
      .transfers(rf_128x64_transfers),
      .leftover(rf_128x64_leftover)
  );

  tb_common_ram_1r1w_test #(
      .WIDTH(64),
      .DEPTH(192)
  ) u_rf_64x64 (
      .clk(clk),
      .traffic(traffic),
      .errors(rf_64x64_errors),
      .transfers(rf_64x64_transfers),
      .leftover(rf_64x64_leftover)
  );

  // Dividers: one and two bits per cycle, odd quotient width, numerator
  // no wider than the quotient, and a denominator wider than the numerator
  tb_common_div_test #(
      .NUM_W(24),
      .DEN_W(16),
      .QUO_W(10),
      .BITS_PER_CYCLE(1)
  ) u_div_a (
      .clk(clk),
      .aresetn(aresetn),
      .traffic(traffic),
      .errors(div_a_errors),
      .transfers(div_a_transfers),
      .leftover(div_a_leftover)
  );

  tb_common_div_test #(
      .NUM_W(24),
      .DEN_W(16),
      .QUO_W(9),
      .BITS_PER_CYCLE(2)
  ) u_div_b (
      .clk(clk),
      .aresetn(aresetn),
      .traffic(traffic),
      .errors(div_b_errors),
      .transfers(div_b_transfers),
      .leftover(div_b_leftover)
  );

  tb_common_div_test #(
      .NUM_W(8),
      .DEN_W(8),
      .QUO_W(8),
      .BITS_PER_CYCLE(2)
  ) u_div_c (
      .clk(clk),
      .aresetn(aresetn),
      .traffic(traffic),
      .errors(div_c_errors),
      .transfers(div_c_transfers),
      .leftover(div_c_leftover)
  );

  tb_common_div_test #(
      .NUM_W(40),
      .DEN_W(8),
      .QUO_W(16),
      .BITS_PER_CYCLE(1)
  ) u_div_d (
      .clk(clk),
      .aresetn(aresetn),
      .traffic(traffic),
      .errors(div_d_errors),
      .transfers(div_d_transfers),
      .leftover(div_d_leftover)
  );

  tb_common_div_test #(
      .NUM_W(16),
      .DEN_W(20),
      .QUO_W(12),
      .BITS_PER_CYCLE(2)
  ) u_div_e (
      .clk(clk),
      .aresetn(aresetn),
      .traffic(traffic),
      .errors(div_e_errors),
      .transfers(div_e_transfers),
      .leftover(div_e_leftover)
  );

  // Pass when clean, drained and busy enough
  task automatic score(input string name, input int errors, input int transfers,
                       input int leftover);
    if ((errors == 0) && (leftover == 0) && (transfers >= MIN_TRANSFERS)) begin
      passed++;
      $display("PASS %s: %0d transfers", name, transfers);
    end else begin
      failed++;
      $display("FAIL %s: %0d errors, %0d transfers, %0d left undelivered", name, errors, transfers,
               leftover);
    end
  endtask

  initial begin
    passed  = 0;
    failed  = 0;
    aresetn = 1'b0;
    traffic = 1'b0;

    // Change reset away from the clock edge, so the checkers' disable
    // condition never races the edge that samples it
    $display("tb_common: reset");
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    aresetn = 1'b1;
    traffic = 1'b1;

    $display("tb_common: random traffic for %0d cycles", FIRST_TRAFFIC_CYCLES);
    repeat (FIRST_TRAFFIC_CYCLES) @(posedge clk);

    $display("tb_common: reset in mid-traffic");
    @(negedge clk);
    aresetn = 1'b0;
    repeat (MID_RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    aresetn = 1'b1;

    $display("tb_common: random traffic for %0d cycles", SECOND_TRAFFIC_CYCLES);
    repeat (SECOND_TRAFFIC_CYCLES) @(posedge clk);

    $display("tb_common: drain");
    traffic <= 1'b0;
    repeat (DRAIN_CYCLES) @(posedge clk);

    score("fifo 4x8", fifo_4x8_errors, fifo_4x8_transfers, fifo_4x8_leftover);
    score("fifo 2x16", fifo_2x16_errors, fifo_2x16_transfers, fifo_2x16_leftover);
    score("fifo 64x108", fifo_64x108_errors, fifo_64x108_transfers, fifo_64x108_leftover);
    score("fifo 256x40", fifo_256x40_errors, fifo_256x40_transfers, fifo_256x40_leftover);
    score("skid 16", skid_16_errors, skid_16_transfers, skid_16_leftover);
    score("skid 1", skid_1_errors, skid_1_transfers, skid_1_leftover);
    score("ram_sp flops 64x16", sp_flops_errors, sp_flops_transfers, sp_flops_leftover);
    score("ram_sp 2048x39 tiles 4096x34", sp_2048x39_errors, sp_2048x39_transfers,
          sp_2048x39_leftover);
    score("ram_sp 256x256 tiles 512x300", sp_256x256_errors, sp_256x256_transfers,
          sp_256x256_leftover);
    score("ram_sp 64x256 tiles 64x100", sp_64x256_errors, sp_64x256_transfers, sp_64x256_leftover);
    score("ram_1r1w flops 32x8", rf_flops_errors, rf_flops_transfers, rf_flops_leftover);
    score("ram_1r1w 128x64 tiles 256x70", rf_128x64_errors, rf_128x64_transfers,
          rf_128x64_leftover);
    score("ram_1r1w 64x64 tiles 192x64", rf_64x64_errors, rf_64x64_transfers, rf_64x64_leftover);
    score("div 24/16 q10 1 bit", div_a_errors, div_a_transfers, div_a_leftover);
    score("div 24/16 q9 2 bits", div_b_errors, div_b_transfers, div_b_leftover);
    score("div 8/8 q8 2 bits", div_c_errors, div_c_transfers, div_c_leftover);
    score("div 40/8 q16 1 bit", div_d_errors, div_d_transfers, div_d_leftover);
    score("div 16/20 q12 2 bits", div_e_errors, div_e_transfers, div_e_leftover);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_common: %0d tests failed", failed);
    end
    $finish;
  end

endmodule
