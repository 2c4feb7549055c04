// Peak unit testbench

`include "ill_ste_defs.vh"

module tb_peak;

`ifdef TB_PEAK_LANES
  localparam int LANES = `TB_PEAK_LANES;
`else
  localparam int LANES = `ILL_ARRAY_LANES;
`endif
  localparam int ACC_W = `ILL_ACC_W;
  localparam int NCC_W = `ILL_NCC_W;
  localparam int PK_W = `ILL_PK_W;
  localparam int MAX_SA = `ILL_MAX_SA;
  localparam int MAX_SL = `ILL_MAX_SL;
  localparam int INDEX_MOD = 1 << `ILL_KERNEL_IDX_W;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam int CYCLE_LIMIT = 3000000;
  localparam int REPORT_LIMIT = 40;
  localparam int QUIET_CYCLES = 40;
  localparam int LONG_STALL_CYCLES = 4000;

  // Rates of the specification in cycles per lag: every comparison a near
  // tie on full groups and on one-lag groups, and no near tie at all
  localparam real NEAR_FULL_LIMIT = 3.1;
  localparam real NEAR_ONE_LIMIT = 18.0;
  localparam real FULL_RATE_LIMIT = (LANES == 16) ? 0.27 : 4.0 / LANES + 0.02;

  // Data scenarios of the reference
  localparam int SCENARIO_RANDOM = 0;
  localparam int SCENARIO_SMOOTH = 1;
  localparam int SCENARIO_ZERO_MIX = 2;
  localparam int SCENARIO_NEGATIVE_ZERO = 3;
  localparam int SCENARIO_TIES = 4;
  localparam int SCENARIO_NEAR_TIES = 5;
  localparam int SCENARIO_SATURATE = 6;
  localparam int SCENARIO_EK_ZERO = 7;
  localparam int SCENARIO_ALL_ZERO = 8;
  localparam int SCENARIO_EXTREME = 9;
  localparam int SCENARIO_TINY = 10;
  localparam int SCENARIO_PLANTED = 11;
  localparam int SCENARIO_GRADED = 12;
  localparam int SCENARIO_ALL_NEAR = 13;
  localparam int SCENARIO_C_ZERO = 14;
  localparam int SCENARIO_COUNT = 15;

  // Result fields of the reference
  localparam int FIELD_LAG_A = 0;
  localparam int FIELD_LAG_L = 1;
  localparam int FIELD_NCC = 2;
  localparam int FIELD_AX_MINUS = 3;
  localparam int FIELD_AX_PLUS = 4;
  localparam int FIELD_LAT_MINUS = 5;
  localparam int FIELD_LAT_PLUS = 6;
  localparam int FIELD_FIT_AX = 7;
  localparam int FIELD_FIT_LAT = 8;
  localparam int FIELD_ZERO = 9;
  localparam int FIELD_EDGE = 10;

  import "DPI-C" function void peak_ref_init(input int seed);
  import "DPI-C" function void peak_ref_kernel(
    input int scenario,
    input int a_lo,
    input int a_hi,
    input int l_lo,
    input int l_hi,
    input int peak_a,
    input int peak_l
  );
  import "DPI-C" function longint peak_ref_corr(
    input int a,
    input int l
  );
  import "DPI-C" function longint peak_ref_energy(
    input int a,
    input int l
  );
  import "DPI-C" function longint peak_ref_kernel_energy();
  import "DPI-C" function void peak_ref_place_other(
    input int a,
    input int l
  );
  import "DPI-C" function void peak_ref_expect(input int empty);
  import "DPI-C" function int peak_ref_field(input int which);

  typedef struct {
    int index;
    int a_lo;
    int a_hi;
    int l_lo;
    int l_hi;
    int centre_a;
    int centre_l;
    bit empty;
    int scenario;
    int peak_a;
    int peak_l;
  } kernel_t;

  typedef struct packed {
    logic [`ILL_GH_W-1:0] header;
    logic [`ILL_KS_W-1:0] kernel;
    logic [LANES*ACC_W-1:0] corr;
    logic [LANES*ACC_W-1:0] energy;
    logic [ACC_W-1:0] kernel_energy;
  } group_t;

  typedef struct packed {
    logic [PK_W-1:0] data;
    logic [PK_W-1:0] care;
    logic [7:0] scenario;
  } expect_t;

  // Clock and reset
  logic aclk = 1'b0;
  logic aresetn = 1'b0;
  logic job_flush = 1'b0;

  always #1 aclk = ~aclk;

  // Unit ports
  logic s_group_valid = 1'b0;
  logic s_group_ready;
  logic [`ILL_GH_W-1:0] s_group_header = '0;
  logic [`ILL_KS_W-1:0] s_group_kernel = '0;
  logic [LANES*ACC_W-1:0] s_group_corr = '0;
  logic [LANES*ACC_W-1:0] s_group_energy = '0;
  logic [ACC_W-1:0] s_group_kernel_energy = '0;
  logic m_peak_valid;
  logic m_peak_ready = 1'b0;
  logic [PK_W-1:0] m_peak_data;

  ill_ste_peak #(
      .LANES(LANES)
  ) u_dut (
      .aclk(aclk),
      .aresetn(aresetn),
      .job_flush(job_flush),
      .s_group_valid(s_group_valid),
      .s_group_ready(s_group_ready),
      .s_group_header(s_group_header),
      .s_group_kernel(s_group_kernel),
      .s_group_corr(s_group_corr),
      .s_group_energy(s_group_energy),
      .s_group_kernel_energy(s_group_kernel_energy),
      .m_peak_valid(m_peak_valid),
      .m_peak_ready(m_peak_ready),
      .m_peak_data(m_peak_data)
  );

  // Scoreboard state
  group_t group_queue[$];
  expect_t expected_peaks[$];
  int passed = 0;
  int failed = 0;
  int reported = 0;
  int cycle = 0;
  int last_progress = 0;
  int kernel_count = 0;
  int group_count = 0;
  int peaks_received = 0;
  int phase_kernels = 0;
  int phase_peaks = 0;
  int phase_stalls = 0;
  int phase_groups = 0;
  int phase_start = 0;
  longint unsigned phase_exact = 0;
  int next_index = 0;
  int ready_percent = 100;
  int stall_left = 0;
  int gap_percent = 0;
  bit watch_quiet = 1'b0;
  string phase_name = "reset";

  // Coverage counts
  int seen_fit_both = 0;
  int seen_edge = 0;
  int seen_zero = 0;
  int seen_saturated = 0;
  int seen_first_group = 0;
  int seen_first_row = 0;
  int seen_last_row = 0;
  int seen_middle_row = 0;
  int seen_zero_energy_peak = 0;
  int seen_ring_stall = 0;
  int seen_internal_stall = 0;
  int scenario_count[SCENARIO_COUNT];

  // Report one failed check
  function automatic void fail(string message);
    failed++;
    if (reported < REPORT_LIMIT) begin
      $error("[%0s] %0s", phase_name, message);
    end else if (reported == REPORT_LIMIT) begin
      $error("[%0s] further failures counted but not printed", phase_name);
    end
    reported++;
  endfunction

  // Comparisons taken by the exact path so far
  function automatic longint unsigned exact_count();
    return u_dut.u_peak_checker.exact_pairs;
  endfunction

  function automatic logic [ACC_W-1:0] random_value();
    return ACC_W'({$urandom, $urandom});
  endfunction

  // Drive result backpressure
  always @(posedge aclk) begin
    cycle <= cycle + 1;
    if (!aresetn) begin
      m_peak_ready <= 1'b0;
    end else if (stall_left > 0) begin
      m_peak_ready <= 1'b0;
      stall_left--;
    end else begin
      m_peak_ready <= ($urandom_range(0, 99) < ready_percent);
    end
  end

  // Present queued groups with the valid/ready handshake
  int gap_left = 0;
  group_t next_group;

  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      s_group_valid <= 1'b0;
    end else begin
      if (s_group_valid && s_group_ready) last_progress = cycle;
      if (s_group_valid && !s_group_ready) seen_ring_stall++;
      if (s_group_valid && !s_group_ready && !m_peak_valid) seen_internal_stall++;
      if (!s_group_valid || s_group_ready) begin
        if (gap_left == 0 && group_queue.size() != 0 && $urandom_range(0, 99) < gap_percent) begin
          gap_left = $urandom_range(1, 5);
        end
        if (gap_left == 0 && group_queue.size() != 0) begin
          next_group = group_queue.pop_front();
          s_group_header <= next_group.header;
          s_group_kernel <= next_group.kernel;
          s_group_corr <= next_group.corr;
          s_group_energy <= next_group.energy;
          s_group_kernel_energy <= next_group.kernel_energy;
          s_group_valid <= 1'b1;
        end else begin
          if (gap_left > 0) gap_left--;
          s_group_header <= `ILL_GH_W'($urandom);
          s_group_corr[ACC_W-1:0] <= random_value();
          s_group_valid <= 1'b0;
        end
      end
    end
  end

  // Pack the sideband carried with every group
  function automatic logic [`ILL_KS_W-1:0] pack_sideband(kernel_t k);
    logic [`ILL_KS_W-1:0] ks = '0;
    ks[`ILL_KS_INDEX] = `ILL_KERNEL_IDX_W'(k.index);
    ks[`ILL_KS_A_LO] = `ILL_LAG_A_W'(k.a_lo);
    ks[`ILL_KS_A_HI] = `ILL_LAG_A_W'(k.a_hi);
    ks[`ILL_KS_L_LO] = `ILL_LAG_L_W'(k.l_lo);
    ks[`ILL_KS_L_HI] = `ILL_LAG_L_W'(k.l_hi);
    ks[`ILL_KS_CENTRE_A] = `ILL_CENTRE_A_W'(k.centre_a);
    ks[`ILL_KS_CENTRE_L] = `ILL_CENTRE_L_W'(k.centre_l);
    ks[`ILL_KS_EMPTY] = k.empty;
    return ks;
  endfunction

  // Queue one group as the array would send it
  function automatic void push_group(kernel_t k, int a0, int l, bit first, bit last, bit row_last);
    group_t g;
    logic [LANES-1:0] mask;
    for (int n = 0; n < LANES; n++) mask[n] = !k.empty && (a0 + n <= k.a_hi);
    g.header = '0;
    g.header[`ILL_GH_LAG_A] = `ILL_LAG_A_W'(a0);
    g.header[`ILL_GH_LAG_L] = `ILL_LAG_L_W'(l);
    g.header[`ILL_GH_MASK] = mask;
    g.header[`ILL_GH_FIRST] = first;
    g.header[`ILL_GH_LAST] = last;
    g.header[`ILL_GH_ROW_LAST] = row_last;
    g.kernel = pack_sideband(k);
    for (int n = 0; n < LANES; n++) begin
      if (mask[n]) begin
        g.corr[n*ACC_W+:ACC_W]   = ACC_W'(peak_ref_corr(a0 + n, l));
        g.energy[n*ACC_W+:ACC_W] = ACC_W'(peak_ref_energy(a0 + n, l));
      end else begin
        g.corr[n*ACC_W+:ACC_W]   = random_value();
        g.energy[n*ACC_W+:ACC_W] = random_value();
      end
    end
    g.kernel_energy = ACC_W'(peak_ref_kernel_energy());
    group_queue.push_back(g);
    group_count++;
  endfunction

  // Queue the expected peak result of one kernel
  function automatic void push_expected(kernel_t k);
    expect_t x;
    int lag_a;
    int lag_l;
    int ncc;
    peak_ref_expect(int'(k.empty));
    x.data = '0;
    x.care = '1;
    x.scenario = 8'(k.scenario);
    lag_a = peak_ref_field(FIELD_LAG_A);
    lag_l = peak_ref_field(FIELD_LAG_L);
    ncc = peak_ref_field(FIELD_NCC);
    x.data[`ILL_PK_INDEX] = `ILL_KERNEL_IDX_W'(k.index);
    x.data[`ILL_PK_CENTRE_A] = `ILL_CENTRE_A_W'(k.centre_a);
    x.data[`ILL_PK_CENTRE_L] = `ILL_CENTRE_L_W'(k.centre_l);
    x.data[`ILL_PK_LAG_A] = `ILL_LAG_A_W'(lag_a);
    x.data[`ILL_PK_LAG_L] = `ILL_LAG_L_W'(lag_l);
    x.data[`ILL_PK_NCC] = NCC_W'(ncc);
    x.data[`ILL_PK_AX_MINUS] = NCC_W'(peak_ref_field(FIELD_AX_MINUS));
    x.data[`ILL_PK_AX_PLUS] = NCC_W'(peak_ref_field(FIELD_AX_PLUS));
    x.data[`ILL_PK_LAT_MINUS] = NCC_W'(peak_ref_field(FIELD_LAT_MINUS));
    x.data[`ILL_PK_LAT_PLUS] = NCC_W'(peak_ref_field(FIELD_LAT_PLUS));
    x.data[`ILL_PK_FIT_AX] = peak_ref_field(FIELD_FIT_AX) != 0;
    x.data[`ILL_PK_FIT_LAT] = peak_ref_field(FIELD_FIT_LAT) != 0;
    x.data[`ILL_PK_ZERO] = peak_ref_field(FIELD_ZERO) != 0;
    x.data[`ILL_PK_EDGE] = peak_ref_field(FIELD_EDGE) != 0;

    // Neighbours of an edge axis are not defined
    if (!x.data[`ILL_PK_FIT_AX]) begin
      x.care[`ILL_PK_AX_MINUS] = '0;
      x.care[`ILL_PK_AX_PLUS]  = '0;
    end
    if (!x.data[`ILL_PK_FIT_LAT]) begin
      x.care[`ILL_PK_LAT_MINUS] = '0;
      x.care[`ILL_PK_LAT_PLUS]  = '0;
    end
    expected_peaks.push_back(x);

    // Count what the kernel covers
    if (x.data[`ILL_PK_FIT_AX] && x.data[`ILL_PK_FIT_LAT]) seen_fit_both++;
    if (x.data[`ILL_PK_EDGE]) seen_edge++;
    if (x.data[`ILL_PK_ZERO]) seen_zero++;
    if (ncc == 32767) seen_saturated++;
    if (!k.empty && peak_ref_kernel_energy() != 0) begin
      if (lag_l == k.l_lo && lag_a < k.a_lo + LANES) seen_first_group++;
      if (lag_l == k.l_lo) seen_first_row++;
      else if (lag_l == k.l_hi) seen_last_row++;
      else seen_middle_row++;
      if (peak_ref_energy(lag_a, lag_l) == 0) seen_zero_energy_peak++;
    end
  endfunction

  // Generate one kernel and queue its groups and result
  function automatic void run_kernel(kernel_t k);
    k.index = next_index;
    next_index = (next_index + 1) % INDEX_MOD;
    if (k.empty) begin
      k.a_lo   = 0;
      k.a_hi   = 0;
      k.l_lo   = 0;
      k.l_hi   = 0;
      k.peak_a = 0;
      k.peak_l = 0;
    end
    if (k.centre_a < 0) k.centre_a = $urandom_range(0, 4095);
    if (k.centre_l < 0) k.centre_l = $urandom_range(0, 63);
    peak_ref_kernel(k.scenario, k.a_lo, k.a_hi, k.l_lo, k.l_hi, k.peak_a, k.peak_l);
    scenario_count[k.scenario]++;
    kernel_count++;

    if (k.empty) begin
      push_group(k, 0, 0, 1'b1, 1'b1, 1'b1);
    end else begin
      for (int l = k.l_lo; l <= k.l_hi; l++) begin
        for (int a0 = k.a_lo; a0 <= k.a_hi; a0 += LANES) begin
          bit row_last = (a0 + LANES > k.a_hi);
          push_group(k, a0, l, (l == k.l_lo) && (a0 == k.a_lo), row_last && (l == k.l_hi),
                     row_last);
        end
      end
    end
    push_expected(k);
  endfunction

  // Build a kernel description from its ranges
  function automatic kernel_t make_kernel(int scenario, int a_lo, int a_hi, int l_lo, int l_hi,
                                          int peak_a, int peak_l, bit empty);
    kernel_t k;
    k.index = 0;
    k.scenario = scenario;
    k.a_lo = a_lo;
    k.a_hi = a_hi;
    k.l_lo = l_lo;
    k.l_hi = l_hi;
    k.peak_a = (peak_a < a_lo || peak_a > a_hi) ? a_lo + int'($urandom_range(0, a_hi - a_lo)) :
        peak_a;
    k.peak_l = (peak_l < l_lo || peak_l > l_hi) ? l_lo + int'($urandom_range(0, l_hi - l_lo)) :
        peak_l;
    k.centre_a = -1;
    k.centre_l = -1;
    k.empty = empty;
    return k;
  endfunction

  // Draw legal ranges, each end anywhere in the search window
  function automatic kernel_t random_kernel(int scenario, int max_axial, int max_lateral);
    int a_lo = int'($urandom_range(0, 2 * MAX_SA)) - MAX_SA;
    int a_hi = a_lo + int'($urandom_range(0, MAX_SA - a_lo));
    int l_lo = int'($urandom_range(0, 2 * MAX_SL)) - MAX_SL;
    int l_hi = l_lo + int'($urandom_range(0, MAX_SL - l_lo));
    if (a_hi - a_lo + 1 > max_axial) a_hi = a_lo + max_axial - 1;
    if (l_hi - l_lo + 1 > max_lateral) l_hi = l_lo + max_lateral - 1;
    return make_kernel(scenario, a_lo, a_hi, l_lo, l_hi, 1000, 1000, 1'b0);
  endfunction

  // Leave out the all-near scenario, which the rate phases run on their own
  function automatic int random_scenario();
    int scenario = $urandom_range(0, SCENARIO_COUNT - 2);
    return (scenario == SCENARIO_ALL_NEAR) ? SCENARIO_C_ZERO : scenario;
  endfunction

  function automatic string field_text(logic [PK_W-1:0] d);
    return $sformatf(
        "lag (%0d, %0d) ncc %0d ax %0d/%0d lat %0d/%0d fit %b%b zero %b edge %b centre (%0d, %0d)",
        $signed(
            d[`ILL_PK_LAG_A]
        ),
        $signed(
            d[`ILL_PK_LAG_L]
        ),
        $signed(
            d[`ILL_PK_NCC]
        ),
        $signed(
            d[`ILL_PK_AX_MINUS]
        ),
        $signed(
            d[`ILL_PK_AX_PLUS]
        ),
        $signed(
            d[`ILL_PK_LAT_MINUS]
        ),
        $signed(
            d[`ILL_PK_LAT_PLUS]
        ),
        d[`ILL_PK_FIT_AX],
        d[`ILL_PK_FIT_LAT],
        d[`ILL_PK_ZERO],
        d[`ILL_PK_EDGE],
        d[`ILL_PK_CENTRE_A],
        d[`ILL_PK_CENTRE_L]
    );
  endfunction

  // Compare one peak result with the head of the queue
  function automatic void check_peak();
    expect_t x;
    if (expected_peaks.size() == 0) begin
      fail(
          $sformatf(
          "unexpected peak for kernel %0d: %0s", m_peak_data[`ILL_PK_INDEX], field_text(m_peak_data)
          ));
      return;
    end
    x = expected_peaks.pop_front();
    if ((m_peak_data & x.care) !== (x.data & x.care)) begin
      fail($sformatf(
           "kernel %0d (scenario %0d): expected %0s, got %0s",
           x.data[`ILL_PK_INDEX],
           x.scenario,
           field_text(
               x.data
           ),
           field_text(
               m_peak_data
           )
           ));
    end else begin
      passed++;
    end
  endfunction

  // Monitor the peak stream
  logic held_valid = 1'b0;
  logic [PK_W-1:0] held_data;

  always @(posedge aclk) begin
    if (aresetn && !job_flush) begin
      if (held_valid) begin
        if (!m_peak_valid) fail("m_peak_valid dropped before ready");
        else if (m_peak_data !== held_data) fail("peak payload changed while stalled");
      end
      held_valid <= m_peak_valid && !m_peak_ready;
      held_data  <= m_peak_data;
      if (m_peak_valid && m_peak_ready) begin
        check_peak();
        peaks_received++;
        last_progress = cycle;
      end
      if (watch_quiet && m_peak_valid) fail("m_peak_valid after flush");
    end else begin
      held_valid <= 1'b0;
    end
  end

  // Stop a hung run
  always @(posedge aclk) begin
    if (aresetn && (cycle - last_progress > WATCHDOG_CYCLES || cycle > CYCLE_LIMIT)) begin
      fail($sformatf(
           "watchdog at cycle %0d: %0d groups queued, %0d results outstanding",
           cycle,
           group_queue.size(),
           expected_peaks.size()
           ));
      finish_run();
    end
  end

  function automatic void finish_run();
    if (expected_peaks.size() != 0) begin
      fail($sformatf("%0d peak results never arrived", expected_peaks.size()));
    end
    $display("coverage: %0d kernels, %0d groups, fit on both axes %0d, edge %0d, zero %0d",
             kernel_count, group_count, seen_fit_both, seen_edge, seen_zero);
    $display("coverage: saturated %0d, first group %0d, first row %0d, middle row %0d",
             seen_saturated, seen_first_group, seen_first_row, seen_middle_row);
    $display("coverage: last row %0d, zero-energy peak %0d, input stall cycles %0d", seen_last_row,
             seen_zero_energy_peak, seen_ring_stall);
    $display("coverage: input stall cycles with no result waiting %0d", seen_internal_stall);
    $display("%0d passed, %0d failed", passed, failed);
`ifdef VERILATOR
    if (failed != 0) $fatal(1);
`endif
    $finish;
  endfunction

  function automatic void start_phase(string name, int ready, int gaps);
    phase_name = name;
    ready_percent = ready;
    gap_percent = gaps;
    phase_kernels = kernel_count;
    phase_peaks = peaks_received;
    phase_stalls = seen_internal_stall;
    phase_groups = group_count;
    phase_start = cycle;
    phase_exact = exact_count();
    $display("[%0s] start at cycle %0d", name, cycle);
  endfunction

  // Wait for every result of the phase
  task automatic drain();
    while (expected_peaks.size() != 0 || group_queue.size() != 0) @(posedge aclk);
    repeat (QUIET_CYCLES) @(posedge aclk);
    $display("[%0s] done at cycle %0d: %0d kernels, %0d groups in %0d cycles, %0d input stalls",
             phase_name, cycle, kernel_count - phase_kernels, group_count - phase_groups,
             cycle - phase_start, seen_internal_stall - phase_stalls);
    $display("[%0s] %0d results, %0d passed, %0d failed, %0d exact comparisons", phase_name,
             peaks_received - phase_peaks, passed, failed, exact_count() - phase_exact);
  endtask

  // Run full-width kernels of one scenario back to back and report the rate
  task automatic measure_rate(string name, int scenario, int kernels, int a_lo, int a_hi,
                              int l_lo, int l_hi, bit expect_exact, real limit);
    int start;
    longint unsigned exact_start;
    int lags;
    start_phase(name, 100, 0);
    start = cycle;
    exact_start = exact_count();
    lags = kernels * (a_hi - a_lo + 1) * (l_hi - l_lo + 1);
    repeat (kernels) begin
      run_kernel(make_kernel(scenario, a_lo, a_hi, l_lo, l_hi, 1000, 1000, 1'b0));
      throttle(300);
    end
    drain();
    $display("[%0s] scenario %0d: %0d lags in %0d cycles, %0.3f cycles per lag, %0d exact comparisons",
             name, scenario, lags, cycle - start - QUIET_CYCLES,
             real'(cycle - start - QUIET_CYCLES) / real'(lags), exact_count() - exact_start);
    if (real'(cycle - start - QUIET_CYCLES) > limit * real'(lags)) begin
      fail($sformatf("scenario %0d took more than %0.1f cycles per lag", scenario, limit));
    end
    if (!expect_exact && exact_count() != exact_start) begin
      fail($sformatf("scenario %0d took %0d exact comparisons, none expected", scenario,
                     exact_count() - exact_start));
    end
  endtask

  // Keep the group queue short so backpressure reaches the driver
  task automatic throttle(int limit);
    while (group_queue.size() > limit) @(posedge aclk);
  endtask

  // Test sequence
  initial begin
    int rows[3];
    static
    int
    rate_scenarios[4] = '{SCENARIO_SMOOTH, SCENARIO_RANDOM, SCENARIO_NEAR_TIES, SCENARIO_EXTREME};
    int failed_before;
    for (int i = 0; i < SCENARIO_COUNT; i++) scenario_count[i] = 0;
    peak_ref_init(int'($urandom));

    // Reset on the falling edge
    repeat (5) @(negedge aclk);
    aresetn = 1'b1;
    @(posedge aclk);
    last_progress = cycle;

    // Random ranges and data
    start_phase("random", 70, 20);
    repeat (1200) begin
      run_kernel(random_kernel(random_scenario(), 2 * MAX_SA + 1, 2 * MAX_SL + 1));
      throttle(200);
    end
    drain();

    // Zero-energy lags mixed with strong peaks
    start_phase("zero_energy", 80, 10);
    for (int i = 0; i < 80; i++) begin
      automatic int scenario = (i % 2 == 0) ? SCENARIO_ZERO_MIX : SCENARIO_NEGATIVE_ZERO;
      if (i % 4 < 2) begin
        run_kernel(make_kernel(scenario, -MAX_SA, MAX_SA, -MAX_SL, MAX_SL, 1000, 1000, 1'b0));
      end else begin
        run_kernel(random_kernel(scenario, 2 * MAX_SA + 1, 2 * MAX_SL + 1));
      end
      throttle(200);
    end
    drain();

    // Exact ties and near-ties one apart in the product
    start_phase("ties", 80, 10);
    for (int i = 0; i < 600; i++) begin
      automatic
      int
      scenario = (i % 3 == 0) ? SCENARIO_TIES : (i % 3 == 1) ? SCENARIO_NEAR_TIES : SCENARIO_GRADED;
      if (i % 4 == 0) begin
        run_kernel(make_kernel(scenario, -MAX_SA, MAX_SA, -MAX_SL, MAX_SL, 1000, 1000, 1'b0));
      end else begin
        run_kernel(random_kernel(scenario, 40, 2 * MAX_SL + 1));
      end
      throttle(200);
    end
    drain();

    // Near-tie pairs in one lane pair, in one group, across a group boundary and across rows
    start_phase("near_ties", 100, 0);
    for (int i = 0; i < 320; i++) begin
      automatic int a_lo = -MAX_SA + int'($urandom_range(0, 3));
      automatic int a_hi = MAX_SA;
      automatic int l_lo = -int'($urandom_range(0, MAX_SL));
      automatic int l_hi = int'($urandom_range(0, MAX_SL));
      automatic int group = int'($urandom_range(0, 5));
      automatic int peak_a = a_lo + LANES * group + 2 * int'($urandom_range(0, LANES / 2 - 1));
      automatic int peak_l = l_lo + int'($urandom_range(0, l_hi - l_lo));
      automatic int other_a = peak_a;
      automatic int other_l = peak_l;
      case (i % 5)
        0: other_a = peak_a + 1;
        1: other_a = peak_a + 4 * int'($urandom_range(1, LANES / 4 - 1)) - (peak_a - a_lo) % 4;
        2: begin
          peak_a  = a_lo + LANES * group + LANES - 1;
          other_a = peak_a + 1;
        end
        3: other_l = (peak_l < l_hi) ? peak_l + 1 : peak_l - 1;
        default: begin
          other_a = a_lo + LANES * int'($urandom_range(0, 7));
          other_l = l_lo + int'($urandom_range(0, l_hi - l_lo));
        end
      endcase
      if (i % 2 == 1) begin
        peak_ref_place_other(peak_a, peak_l);
        run_kernel(make_kernel(SCENARIO_NEAR_TIES, a_lo, a_hi, l_lo, l_hi, other_a, other_l, 1'b0));
      end else begin
        peak_ref_place_other(other_a, other_l);
        run_kernel(make_kernel(SCENARIO_NEAR_TIES, a_lo, a_hi, l_lo, l_hi, peak_a, peak_l, 1'b0));
      end
      throttle(200);
    end
    drain();

    // Every comparison a near tie, then kernels whose comparisons never need the exact path
    measure_rate("all_near", SCENARIO_ALL_NEAR, 4, -MAX_SA, MAX_SA - 1, -MAX_SL, MAX_SL, 1'b1,
                 (LANES == 16) ? NEAR_FULL_LIMIT : NEAR_ONE_LIMIT);
    measure_rate("all_near_group", SCENARIO_ALL_NEAR, 20, -8, 7, -MAX_SL, MAX_SL, 1'b1,
                 NEAR_ONE_LIMIT);
    measure_rate("all_near_four", SCENARIO_ALL_NEAR, 60, -2, 1, -MAX_SL, MAX_SL, 1'b1,
                 NEAR_ONE_LIMIT);
    measure_rate("all_near_two", SCENARIO_ALL_NEAR, 60, 3, 4, -MAX_SL, MAX_SL, 1'b1,
                 NEAR_ONE_LIMIT);
    measure_rate("all_near_one", SCENARIO_ALL_NEAR, 60, 5, 5, -MAX_SL, MAX_SL, 1'b1,
                 NEAR_ONE_LIMIT);
    measure_rate("short_four", SCENARIO_TINY, 60, -2, 1, -MAX_SL, MAX_SL, 1'b0, NEAR_ONE_LIMIT);
    measure_rate("short_one", SCENARIO_TINY, 60, 5, 5, -MAX_SL, MAX_SL, 1'b0, NEAR_ONE_LIMIT);
    measure_rate("zero_kernel", SCENARIO_EK_ZERO, 4, -MAX_SA, MAX_SA - 1, -MAX_SL, MAX_SL, 1'b0,
                 FULL_RATE_LIMIT);
    measure_rate("zero_corr", SCENARIO_C_ZERO, 4, -MAX_SA, MAX_SA - 1, -MAX_SL, MAX_SL, 1'b0,
                 FULL_RATE_LIMIT);
    measure_rate("zero_lags", SCENARIO_ALL_ZERO, 4, -MAX_SA, MAX_SA - 1, -MAX_SL, MAX_SL, 1'b0,
                 FULL_RATE_LIMIT);
    measure_rate("exact_operands", SCENARIO_TINY, 4, -MAX_SA, MAX_SA - 1, -MAX_SL, MAX_SL, 1'b0,
                 FULL_RATE_LIMIT);

    // Peaks in the first, a middle and the last row, and in the first group
    start_phase("peak_rows", 100, 0);
    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 1) ready_percent = 40;
      foreach (rows[r]) begin
        for (int column = 0; column < 5; column++) begin
          automatic int l_lo = -MAX_SL + int'($urandom_range(0, 2)) * (pass + 1);
          automatic int l_hi = MAX_SL - int'($urandom_range(0, 2));
          automatic int a_lo = -MAX_SA + int'($urandom_range(0, 5));
          automatic int a_hi = MAX_SA - int'($urandom_range(0, 5));
          automatic int peak_l = (r == 0) ? l_lo : (r == 1) ? (l_lo + l_hi) / 2 : l_hi;
          int peak_a;
          case (column)
            0: peak_a = a_lo;
            1: peak_a = a_lo + 1 + int'($urandom_range(0, LANES - 2));
            2: peak_a = (a_lo + a_hi) / 2;
            3: peak_a = a_lo + LANES;
            default: peak_a = a_hi - 1;
          endcase
          run_kernel(make_kernel(
                     (column % 2 == 0) ? SCENARIO_SMOOTH : SCENARIO_PLANTED,
                     a_lo,
                     a_hi,
                     l_lo,
                     l_hi,
                     peak_a,
                     peak_l,
                     1'b0
                     ));
          throttle(400);
        end
      end
    end
    drain();

    // Short rows of one group, one-lag axial ranges and seventeen rows
    start_phase("short_rows", 100, 0);
    for (int i = 0; i < 120; i++) begin
      automatic int a_lo = int'($urandom_range(0, 2 * MAX_SA)) - MAX_SA;
      automatic int width = (i % 3 == 0) ? 1 : int'($urandom_range(1, LANES));
      automatic int a_hi = (a_lo + width - 1 > MAX_SA) ? MAX_SA : a_lo + width - 1;
      automatic int l_lo = (i % 5 == 4) ? int'($urandom_range(0, 2 * MAX_SL)) - MAX_SL : -MAX_SL;
      automatic int l_hi = (i % 5 == 4) ? l_lo : MAX_SL;
      automatic int peak_l = (i % 3 == 0) ? l_lo : (i % 3 == 1) ? (l_lo + l_hi) / 2 : l_hi;
      if (i == 60) ready_percent = 50;
      run_kernel(make_kernel(
                 (i % 4 == 3) ? SCENARIO_RANDOM : SCENARIO_SMOOTH,
                 a_lo,
                 a_hi,
                 l_lo,
                 l_hi,
                 1000,
                 peak_l,
                 1'b0
                 ));
      throttle(300);
    end
    drain();

    // Single-lag axes right after full ranges
    start_phase("single_lag", 100, 0);
    for (int i = 0; i < 60; i++) begin
      automatic int a_single = int'($urandom_range(0, 2 * MAX_SA)) - MAX_SA;
      automatic int l_single = int'($urandom_range(0, 2 * MAX_SL)) - MAX_SL;
      if (i == 30) ready_percent = 60;
      run_kernel(make_kernel(
                 SCENARIO_SMOOTH,
                 -MAX_SA,
                 MAX_SA,
                 -MAX_SL,
                 MAX_SL,
                 1000,
                 int'($urandom_range(
                     0, 2 * MAX_SL
                 )) - MAX_SL,
                 1'b0
                 ));
      case (i % 4)
        0:
        run_kernel(make_kernel(
                   random_scenario(), a_single, a_single, -MAX_SL, MAX_SL, 1000, 1000, 1'b0));
        1:
        run_kernel(make_kernel(
                   random_scenario(), -MAX_SA, MAX_SA, l_single, l_single, 1000, 1000, 1'b0));
        2:
        run_kernel(make_kernel(
                   random_scenario(), a_single, a_single, l_single, l_single, 1000, 1000, 1'b0));
        default: run_kernel(make_kernel(SCENARIO_SMOOTH, 0, 0, -1, 1, 0, 0, 1'b0));
      endcase
      throttle(400);
    end
    drain();

    // Empty kernels and zero kernel energy between ordinary kernels
    start_phase("empty", 75, 20);
    for (int i = 0; i < 120; i++) begin
      case (i % 5)
        0: run_kernel(make_kernel(SCENARIO_RANDOM, 0, 0, 0, 0, 0, 0, 1'b1));
        1: run_kernel(make_kernel(SCENARIO_EK_ZERO, 0, 0, 0, 0, 0, 0, 1'b1));
        2: run_kernel(random_kernel(SCENARIO_EK_ZERO, 2 * MAX_SA + 1, 2 * MAX_SL + 1));
        3: run_kernel(random_kernel(SCENARIO_ALL_ZERO, 40, 2 * MAX_SL + 1));
        default: run_kernel(random_kernel(random_scenario(), 2 * MAX_SA + 1, 2 * MAX_SL + 1));
      endcase
      if (i % 10 == 9) gap_percent = (gap_percent == 0) ? 20 : 0;
      throttle(200);
    end
    drain();

    // Identical frames, largest and smallest values
    start_phase("saturate", 80, 0);
    for (int i = 0; i < 90; i++) begin
      automatic
      int
      scenario = (i % 3 == 0) ? SCENARIO_SATURATE : (i % 3 == 1) ? SCENARIO_EXTREME : SCENARIO_TINY;
      run_kernel(random_kernel(scenario, 2 * MAX_SA + 1, 2 * MAX_SL + 1));
      throttle(200);
    end
    drain();

    // Back-to-back kernels with no gaps and no backpressure
    start_phase("back_to_back", 100, 0);
    for (int i = 0; i < 300; i++) begin
      run_kernel(
          random_kernel(
          random_scenario(), (i % 2 == 0) ? 20 : 2 * MAX_SA + 1, (i % 3 == 0) ? 2 : 2 * MAX_SL + 1
          ));
      throttle(300);
    end
    drain();

    // Random and long backpressure on the result
    start_phase("backpressure", 20, 0);
    for (int i = 0; i < 60; i++) begin
      run_kernel(random_kernel(random_scenario(), 2 * MAX_SA + 1, 2 * MAX_SL + 1));
      if (i % 15 == 5) stall_left = LONG_STALL_CYCLES / 2 + $urandom_range(0, LONG_STALL_CYCLES);
      throttle(300);
    end
    drain();

    // Measure the rate on one-group and full-range kernels by data kind
    start_phase("rate", 100, 0);
    foreach (rate_scenarios[i]) begin
      for (int wide = 0; wide < 2; wide++) begin
        automatic int start = cycle;
        automatic int groups = group_count;
        automatic int axial = (wide != 0) ? MAX_SA : 8;
        automatic int lateral = (wide != 0) ? MAX_SL : 0;
        repeat ((wide != 0) ? 4 : 40) begin
          run_kernel(
              make_kernel(
              rate_scenarios[i], -axial, axial - 1 + wide, -lateral, lateral, 1000, 1000, 1'b0));
        end
        groups = group_count - groups;
        drain();
        $display("[rate] scenario %0d: %0d groups in %0d cycles", rate_scenarios[i], groups,
                 cycle - start);
      end
    end

    // Flush in the middle of a kernel, then resume
    start_phase("flush", 70, 0);
    repeat (3)
    run_kernel(make_kernel(SCENARIO_SMOOTH, -MAX_SA, MAX_SA, -MAX_SL, MAX_SL, 1000, 1000, 1'b0));
    while (peaks_received - phase_peaks < 1 || group_queue.size() > 100) @(posedge aclk);
    stall_left = 3;
    @(posedge aclk);
    job_flush <= 1'b1;
    group_queue.delete();
    @(posedge aclk);
    job_flush <= 1'b0;
    expected_peaks.delete();
    @(posedge aclk);
    failed_before = failed;
    watch_quiet   = 1'b1;
    repeat (QUIET_CYCLES) @(posedge aclk);
    watch_quiet = 1'b0;
    if (failed == failed_before) passed++;
    phase_peaks = peaks_received;
    repeat (20) begin
      run_kernel(random_kernel(random_scenario(), 2 * MAX_SA + 1, 2 * MAX_SL + 1));
      throttle(200);
    end
    drain();

    for (int i = 0; i < SCENARIO_COUNT; i++) begin
      $display("coverage: scenario %0d ran %0d kernels", i, scenario_count[i]);
    end
    finish_run();
  end

endmodule
