// Delay generator unit testbench

`include "ill_pwb_defs.vh"

module tb_pwb_delay;

  localparam int GENERATORS = `ILL_PWB_GENERATORS;
  localparam int RX_W = `ILL_PWB_RX64_W;
  localparam int WEIGHT_W = `ILL_PWB_WEIGHT_W;
  localparam int POS_W = `ILL_PWB_POS_W;
  localparam int TX_W = `ILL_PWB_TX_W;
  localparam int TX_FRAC = `ILL_PWB_TX_FRAC;
  localparam int APOD_ENTRIES = `ILL_PWB_APOD_ENTRIES;
  localparam int MIN_PITCH = `ILL_PWB_MIN_PITCH16;
  localparam int MAX_PITCH = `ILL_PWB_MAX_PITCH16;
  localparam int LAST_ROW = `ILL_PWB_ROW_LIMIT - 1;
  localparam int MAX_PASS_ROWS = (1 << `ILL_PWB_ROWS_W) - 1;
  localparam int ROW_A_MAX = `ILL_PWB_ROW_A_MAX;
  localparam int OUTSIDE = APOD_ENTRIES;
  localparam int STEPS = `ILL_PWB_STEPS;
  localparam int WATCHDOG_CYCLES = 4000;
  localparam int REPORT_LIMIT = 20;
  localparam int PROGRESS_ROWS = 8192;
  localparam int LONG_PASS_ROWS = 200;
  localparam int LOAD_CYCLES = 160;
  localparam int PITCH_ROUNDS = 3;
  localparam int FULL_EXTRA_PITCHES = 3;

  import "DPI-C" function int delay_ref_rx(
    input int row,
    input int offset
  );
  import "DPI-C" function int delay_ref_rx64(
    input int row,
    input int offset
  );
  import "DPI-C" function int delay_ref_index(
    input int offset,
    input int aperture
  );

  typedef struct {
    int position;
    int row0;
    int rows;
    longint tx0;
    longint tx1;
    longint row_a;
    bit lane1;
    bit half;
    bit half_last;
    int accepted;
    bit idle;
  } pass_t;

  // Clock, reset and the unit
  logic aclk = 1'b0;
  logic aresetn = 1'b0;
  logic [`ILL_PWB_CFG_W-1:0] cfg = '0;
  logic [`ILL_PWB_APOD_W-1:0] cfg_apod = '0;
  logic job_flush = 1'b0;
  logic pass_valid = 1'b0;
  logic pass_ready;
  logic [`ILL_PWB_PD_W-1:0] pass_data = '0;
  logic row_valid;
  logic row_ready = 1'b0;
  logic [POS_W-1:0] row_base0;
  logic [POS_W-1:0] row_base1;
  logic [GENERATORS*RX_W-1:0] row_rx;
  logic [GENERATORS*WEIGHT_W-1:0] row_weight;
  logic row_first;
  logic row_last;
  logic row_half;
  logic row_half_last;
  logic row_lane1;

  always #1 aclk = !aclk;

  ill_pwb_delay u_dut (
      .aclk(aclk),
      .aresetn(aresetn),
      .cfg(cfg),
      .cfg_apod(cfg_apod),
      .job_flush(job_flush),
      .s_pass_valid(pass_valid),
      .s_pass_ready(pass_ready),
      .s_pass_data(pass_data),
      .m_row_valid(row_valid),
      .m_row_ready(row_ready),
      .m_row_base0(row_base0),
      .m_row_base1(row_base1),
      .m_row_rx(row_rx),
      .m_row_weight(row_weight),
      .m_row_first(row_first),
      .m_row_last(row_last),
      .m_row_half(row_half),
      .m_row_half_last(row_half_last),
      .m_row_lane1(row_lane1)
  );

  // Job settings
  int seed = 1;
  int pitch;
  int t0;
  int amin16;
  int slope;

  // Passes to send, and passes sent whose rows are due
  pass_t send_q[$];
  pass_t due_q[$];
  int row_in_pass;

  // Traffic rates in percent
  int pass_rate = 100;
  int ready_rate = 100;

  // Counts
  int cycle;
  int last_progress;
  int failures;
  int passed;
  int failed;
  int rows_checked;
  int rx_checked;
  int weights_checked;
  int inside_checked;
  int bases_checked;
  int passes_checked;
  int stall_cycles;
  int full_passes;
  int early_starts;
  int early_start_gaps;
  int idle_starts;
  int idle_start_cycles;
  int last_row_cycle;
  bit seen_index[APOD_ENTRIES+1];
  bit seen_step[STEPS];
  int seen_pitch[MAX_PITCH+1];

  function automatic void fail(string message);
    failures++;
    if (failures <= REPORT_LIMIT) begin
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  // Random helpers
  function automatic longint random_long(longint low, longint high);
    longint span;
    span = high - low + 1;
    return low + longint'({$urandom, $urandom} % span);
  endfunction

  function automatic int signed_position(logic [POS_W-1:0] position);
    return int'($signed(position));
  endfunction

  function automatic logic [`ILL_PWB_PD_W-1:0] pack_pass(pass_t pass);
    logic [`ILL_PWB_PD_W-1:0] data;
    for (int word = 0; word < `ILL_PWB_PD_W; word += 32) begin
      data[word+:32] = $urandom;
    end
    data[`ILL_PWB_PD_TX0] = pass.tx0[TX_W-1:0];
    data[`ILL_PWB_PD_TX1] = pass.tx1[TX_W-1:0];
    data[`ILL_PWB_PD_ROW_A] = pass.row_a[`ILL_PWB_ROW_A_W-1:0];
    data[`ILL_PWB_PD_ROW0] = pass.row0[`ILL_PWB_ROW_W-1:0];
    data[`ILL_PWB_PD_ROWS] = pass.rows[`ILL_PWB_ROWS_W-1:0];
    data[`ILL_PWB_PD_XPOS] = pass.position[`ILL_PWB_XPOS_W-1:0];
    data[`ILL_PWB_PD_LANE1] = pass.lane1;
    data[`ILL_PWB_PD_HALF] = pass.half;
    data[`ILL_PWB_PD_HALF_LAST] = pass.half_last;
    return data;
  endfunction

  // A pass at a column position, from row0 for rows rows
  function automatic pass_t make_pass(int position, int row0, int rows);
    pass_t pass;
    int pick;
    pass.position = position;
    pass.row0 = row0;
    pass.rows = rows;
    pick = $urandom_range(3);
    pass.row_a = (pick == 0) ?
        0 : (pick == 1) ? longint'(ROW_A_MAX) : random_long(0, longint'(ROW_A_MAX));
    pass.tx0 = random_long(-(longint'(1) << 40), (longint'(1) << 40) - 1);
    pass.tx1 = pass.tx0 + random_long(-(longint'(1) << 30), longint'(1) << 30);
    pass.lane1 = ($urandom_range(1) != 0);
    pass.half = ($urandom_range(1) != 0);
    pass.half_last = ($urandom_range(1) != 0);
    return pass;
  endfunction

  // Rows of a random pass: mostly short, some long, a few of one to three
  function automatic int random_rows();
    int pick;
    pick = $urandom_range(99);
    if (pick < 10) begin
      return 1 + $urandom_range(2);
    end else if (pick < 65) begin
      return 4 + $urandom_range(60);
    end
    return 65 + $urandom_range(400);
  endfunction

  // Positions 0 and 127 p16, whole and half pitches, and any in between
  function automatic int random_position(int pitch16);
    int pick;
    pick = $urandom_range(5);
    case (pick)
      0: return 0;
      1: return 127 * pitch16;
      2: return pitch16 * $urandom_range(127);
      3: return (pitch16 / 2) * $urandom_range(254);
      default: return $urandom_range(127 * pitch16);
    endcase
  endfunction

  // Start a job: pitch, t0, F-number, minimum aperture and a table of distinct weights
  task automatic start_job(int pitch16);
    int fnum;
    int amin;
    int weights[$];
    pitch = pitch16;
    seen_pitch[pitch16]++;
    fnum = `ILL_PWB_MIN_FNUM16 + $urandom_range(`ILL_PWB_MAX_FNUM16 - `ILL_PWB_MIN_FNUM16);
    amin = `ILL_PWB_MIN_AMIN + $urandom_range(`ILL_PWB_MAX_AMIN - `ILL_PWB_MIN_AMIN);
    amin16 = amin * pitch16;
    slope = 65536 / fnum;
    t0 = $urandom_range((1 << `ILL_PWB_T0_W) - 1);
    for (int word = 0; word < `ILL_PWB_CFG_W; word += 32) begin
      cfg[word+:32] = $urandom;
    end
    cfg[`ILL_PWB_CFG_PITCH] = pitch16[`ILL_PWB_PITCH_W-1:0];
    cfg[`ILL_PWB_CFG_T0] = t0[`ILL_PWB_T0_W-1:0];
    cfg[`ILL_PWB_CFG_AMIN16] = amin16[`ILL_PWB_AMIN16_W-1:0];
    cfg[`ILL_PWB_CFG_SLOPE] = slope[`ILL_PWB_SLOPE_W-1:0];
    for (int value = 1; value < 256; value++) begin
      weights.push_back(value);
    end
    weights.shuffle();
    for (int index = 0; index < APOD_ENTRIES; index++) begin
      cfg_apod[index*WEIGHT_W+:WEIGHT_W] = weights[index][WEIGHT_W-1:0];
    end
  endtask

  // Send the passes
  always @(posedge aclk) begin
    bit taken;
    cycle++;
    taken = pass_valid && pass_ready;
    if (!aresetn || job_flush) begin
      pass_valid <= 1'b0;
    end else begin
      if (taken) begin
        send_q[0].accepted = cycle;
        send_q[0].idle = (due_q.size() == 0);
        due_q.push_back(send_q.pop_front());
      end
      if (!pass_valid || taken) begin
        if ((send_q.size() != 0) && ($urandom_range(99) < pass_rate)) begin
          pass_valid <= 1'b1;
          pass_data  <= pack_pass(send_q[0]);
        end else begin
          pass_valid <= 1'b0;
        end
      end
    end
  end

  // Stall the rows
  always @(posedge aclk) begin
    row_ready <= aresetn && ($urandom_range(99) < ready_rate);
    if (row_valid && !row_ready) begin
      stall_cycles++;
    end
  end

  // Check each row taken
  always @(posedge aclk) begin
    if (aresetn && !job_flush && row_valid && row_ready) begin
      check_row();
      last_progress = cycle;
    end
  end

  function automatic void check_row();
    pass_t pass;
    int row;
    int aperture;
    int slope_aperture;
    int offset;
    int expected_rx;
    int index;
    int expected_weight;
    int errors;
    logic [POS_W-1:0] expected_base0;
    logic [POS_W-1:0] expected_base1;
    int base0;
    int base1;
    int wanted0;
    int wanted1;
    if (due_q.size() == 0) begin
      fail("row with no pass due");
      return;
    end
    pass = due_q[0];
    row = pass.row0 + row_in_pass;
    slope_aperture = int'((longint'(row) * slope) >>> 10);
    aperture = (slope_aperture > amin16) ? slope_aperture : amin16;
    errors = 0;

    // Receive terms and weights of every generator
    for (int slot = 0; slot < GENERATORS; slot++) begin
      offset = pass.position - (slot - 1) * pitch;
      expected_rx = delay_ref_rx64(row, offset);
      index = delay_ref_index(offset, aperture);
      expected_weight = (index == OUTSIDE) ? 0 : int'(cfg_apod[index*WEIGHT_W+:WEIGHT_W]);
      seen_index[index] = 1'b1;
      rx_checked++;
      weights_checked++;
      if (index != OUTSIDE) begin
        inside_checked++;
      end
      if (row_rx[slot*RX_W+:RX_W] != expected_rx[RX_W-1:0]) begin
        errors++;
        if (errors <= 2) begin
          fail($sformatf(
               "pitch %0d row %0d slot %0d d16 %0d: rx %0d, expected %0d",
               pitch,
               row,
               slot,
               offset,
               row_rx[slot*RX_W+:RX_W],
               expected_rx
               ));
        end
      end
      if (row_weight[slot*WEIGHT_W+:WEIGHT_W] != expected_weight[WEIGHT_W-1:0]) begin
        errors++;
        if (errors <= 2) begin
          fail($sformatf(
               "pitch %0d row %0d slot %0d d16 %0d aperture %0d: weight %0d, expected %0d (index %0d)",
               pitch,
               row,
               slot,
               offset,
               aperture,
               row_weight[slot*WEIGHT_W+:WEIGHT_W],
               expected_weight,
               index
               ));
        end
      end
      if (row_in_pass != 0) begin
        int step = delay_ref_rx(row, offset) - delay_ref_rx(row - 1, offset);
        if (step >= 0 && step < STEPS) begin
          seen_step[step] = 1'b1;
        end
      end
    end

    // Transmit terms
    expected_base0 = POS_W'(((pass.tx0 + row_in_pass * pass.row_a + (longint'(1) << (TX_FRAC - 1)))
                             >>> TX_FRAC) - t0);
    expected_base1 = POS_W'(((pass.tx1 + row_in_pass * pass.row_a + (longint'(1) << (TX_FRAC - 1)))
                             >>> TX_FRAC) - t0);
    bases_checked += 2;
    if ((row_base0 != expected_base0) || (row_base1 != expected_base1)) begin
      base0   = signed_position(row_base0);
      base1   = signed_position(row_base1);
      wanted0 = signed_position(expected_base0);
      wanted1 = signed_position(expected_base1);
      fail($sformatf("row %0d: bases %0d %0d, expected %0d %0d", row, base0, base1, wanted0, wanted1
           ));
    end

    // Flags
    if ((row_first != (row_in_pass == 0)) || (row_last != (row_in_pass == pass.rows - 1)) ||
        (row_half != pass.half) || (row_half_last != pass.half_last) ||
        (row_lane1 != pass.lane1)) begin
      fail($sformatf(
           "row %0d of %0d: flags first %0d last %0d half %0d half last %0d lane 1 %0d",
           row_in_pass,
           pass.rows,
           row_first,
           row_last,
           row_half,
           row_half_last,
           row_lane1
           ));
    end

    // Start cost of a pass taken early enough to load while the one before ran
    if ((row_in_pass == 0) && (passes_checked != 0) && (ready_rate == 100) &&
        (pass.accepted + LOAD_CYCLES <= last_row_cycle)) begin
      early_starts++;
      early_start_gaps += cycle - last_row_cycle - 1;
    end
    if ((row_in_pass == 0) && pass.idle) begin
      idle_starts++;
      idle_start_cycles = cycle - pass.accepted;
    end
    last_row_cycle = cycle;

    rows_checked++;
    if (rows_checked % PROGRESS_ROWS == 0) begin
      $display("[progress] cycle %0d: %0d rows, %0d receive values, %0d failures", cycle,
               rows_checked, rx_checked, failures);
    end
    row_in_pass++;
    if (row_in_pass == pass.rows) begin
      void'(due_q.pop_front());
      row_in_pass = 0;
      passes_checked++;
      if (pass.rows == MAX_PASS_ROWS) begin
        full_passes++;
      end
    end
  endfunction

  // Wait until every pass sent has left
  task automatic drain(string name);
    last_progress = cycle;
    while ((send_q.size() != 0) || (due_q.size() != 0)) begin
      @(posedge aclk);
      if (cycle - last_progress > WATCHDOG_CYCLES) begin
        fail($sformatf(
             "[%0s] watchdog: %0d passes unsent, %0d due, row %0d of the oldest",
             name,
             send_q.size(),
             due_q.size(),
             row_in_pass
             ));
        send_q.delete();
        due_q.delete();
        row_in_pass = 0;
        flush_unit();
        break;
      end
    end
    repeat (4) @(posedge aclk);
  endtask

  task automatic flush_unit();
    @(negedge aclk);
    job_flush = 1'b1;
    @(negedge aclk);
    job_flush = 1'b0;
  endtask

  // Run one phase and count it
  task automatic finish_phase(string name, int failures_before, int rows_before, int start);
    $display("[%0s] done at cycle %0d: %0d rows in %0d cycles, %0d failures", name, cycle,
             rows_checked - rows_before, cycle - start, failures - failures_before);
    if (failures == failures_before) begin
      passed++;
    end else begin
      failed++;
    end
  endtask

  // Passes from row 0 and row 1 through every row, at both ends of the array
  task automatic phase_full(int pitch16, int position0, int position1);
    int failures_before = failures;
    int rows_before = rows_checked;
    int start = cycle;
    $display("[full] cycle %0d: pitch %0d, rows 0 to %0d at %0d and 1 to %0d at %0d", cycle,
             pitch16, MAX_PASS_ROWS - 1, position0, LAST_ROW, position1);
    start_job(pitch16);
    pass_rate  = 100;
    ready_rate = 90;
    send_q.push_back(make_pass(position0, 0, MAX_PASS_ROWS));
    send_q.push_back(make_pass(position1, 1, MAX_PASS_ROWS));
    drain("full");
    finish_phase("full", failures_before, rows_before, start);
  endtask

  // Every pitch, with random positions, first rows and lengths
  task automatic phase_pitches(int round);
    int failures_before = failures;
    int rows_before = rows_checked;
    int start = cycle;
    $display("[pitches] cycle %0d: round %0d, pitches %0d to %0d", cycle, round, MIN_PITCH,
             MAX_PITCH);
    for (int pitch16 = MIN_PITCH; pitch16 <= MAX_PITCH; pitch16++) begin
      int passes = 4 + $urandom_range(5);
      start_job(pitch16);
      pass_rate  = 20 + $urandom_range(80);
      ready_rate = ($urandom_range(3) == 0) ? 100 : 40 + $urandom_range(60);
      for (int pass = 0; pass < passes; pass++) begin
        int rows = random_rows();
        send_q.push_back(make_pass(
                         random_position(pitch16), $urandom_range(LAST_ROW + 1 - rows), rows));
      end
      drain("pitches");
      if (pitch16 % 8 == 0) begin
        $display("[pitches] cycle %0d: pitch %0d done, %0d passes, %0d rows", cycle, pitch16,
                 passes_checked, rows_checked);
      end
    end
    finish_phase("pitches", failures_before, rows_before, start);
  endtask

  // Long passes back to back, with and without stalls
  task automatic phase_back_to_back();
    int failures_before = failures;
    int rows_before = rows_checked;
    int start = cycle;
    int pitch16 = MIN_PITCH + $urandom_range(MAX_PITCH - MIN_PITCH);
    $display("[back_to_back] cycle %0d: pitch %0d", cycle, pitch16);
    start_job(pitch16);
    pass_rate  = 100;
    ready_rate = 100;
    for (int pass = 0; pass < 6; pass++) begin
      int rows = LONG_PASS_ROWS + $urandom_range(300);
      send_q.push_back(make_pass(random_position(pitch16), $urandom_range(LAST_ROW + 1 - rows), rows
                       ));
    end
    drain("back_to_back");
    ready_rate = 15;
    for (int pass = 0; pass < 4; pass++) begin
      int rows = random_rows();
      send_q.push_back(make_pass(random_position(pitch16), $urandom_range(LAST_ROW + 1 - rows), rows
                       ));
    end
    drain("back_to_back");
    finish_phase("back_to_back", failures_before, rows_before, start);
  endtask

  // Flush in the middle of a pass, then run a new job
  task automatic phase_flush();
    int failures_before = failures;
    int rows_before = rows_checked;
    int start = cycle;
    int pitch16;
    for (int round = 0; round < 3; round++) begin
      pitch16 = MIN_PITCH + $urandom_range(MAX_PITCH - MIN_PITCH);
      $display("[flush] cycle %0d: pitch %0d, round %0d", cycle, pitch16, round);
      start_job(pitch16);
      pass_rate  = 100;
      ready_rate = 70;
      for (int pass = 0; pass < 4; pass++) begin
        int rows = random_rows();
        send_q.push_back(make_pass(
                         random_position(pitch16), $urandom_range(LAST_ROW + 1 - rows), rows));
      end
      repeat (20 + $urandom_range(400)) @(posedge aclk);
      flush_unit();
      send_q.delete();
      due_q.delete();
      row_in_pass = 0;
      repeat (2) @(posedge aclk);
      if (row_valid) begin
        fail("row valid after a flush");
      end
      start_job(MIN_PITCH + $urandom_range(MAX_PITCH - MIN_PITCH));
      for (int pass = 0; pass < 3; pass++) begin
        int rows = random_rows();
        send_q.push_back(make_pass(random_position(pitch), $urandom_range(LAST_ROW + 1 - rows), rows
                         ));
      end
      drain("flush");
    end
    finish_phase("flush", failures_before, rows_before, start);
  endtask

  initial begin
    int extra_pitch;
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    $display("unit_pwb_delay: seed %0d", seed);
    repeat (4) @(posedge aclk);
    aresetn <= 1'b1;
    repeat (2) @(posedge aclk);

    phase_back_to_back();
    phase_flush();
    for (int round = 0; round < PITCH_ROUNDS; round++) begin
      phase_pitches(round);
    end
    phase_full(MIN_PITCH, 0, 127 * MIN_PITCH);
    phase_full(MAX_PITCH, 127 * MAX_PITCH, 0);
    for (int extra = 0; extra < FULL_EXTRA_PITCHES; extra++) begin
      extra_pitch = MIN_PITCH + 1 + $urandom_range(MAX_PITCH - MIN_PITCH - 2);
      phase_full(extra_pitch, random_position(extra_pitch), random_position(extra_pitch));
    end

    $display(
        "coverage: %0d passes, %0d rows, %0d receive values, %0d weights (%0d inside), %0d bases",
        passes_checked, rows_checked, rx_checked, weights_checked, inside_checked, bases_checked);
    $display("coverage: %0d passes through rows 0 to %0d or 1 to %0d, %0d row stall cycles",
             full_passes, MAX_PASS_ROWS - 1, LAST_ROW, stall_cycles);
    $display("coverage: steps seen %p, indices seen %0d of %0d", seen_step,
             seen_index.sum() with (int'(item)), APOD_ENTRIES + 1);
    $display("coverage: %0d passes loaded while the one before ran, %0d idle cycles before them",
             early_starts, early_start_gaps);
    $display(
        "coverage: %0d passes taken by an idle unit, the last one's first row %0d cycles after it",
        idle_starts, idle_start_cycles);
    for (int pitch16 = MIN_PITCH; pitch16 <= MAX_PITCH; pitch16++) begin
      if (seen_pitch[pitch16] == 0) begin
        fail($sformatf("pitch %0d never ran", pitch16));
      end
    end
    if (seen_step.sum() with (int'(item)) != STEPS) begin
      fail("not every step from 0 to 8 was seen");
    end
    if (seen_index.sum() with (int'(item)) != APOD_ENTRIES + 1) begin
      fail("not every table index was seen");
    end
    if (early_start_gaps != 0) begin
      fail($sformatf(
           "%0d idle cycles before passes loaded while the one before ran", early_start_gaps));
    end
    if (failures != 0) begin
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failures == 0) begin
      $display("unit_pwb_delay: seed %0d, PASS", seed);
    end else begin
      $display("unit_pwb_delay: seed %0d, FAIL with %0d failures in %0d rows", seed, failures,
               rows_checked);
      $fatal(1);
    end
    $finish;
  end

endmodule
