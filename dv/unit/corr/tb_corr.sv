// Correlation array unit testbench

`include "ill_ste_defs.vh"

module tb_corr;

  localparam int LANES = `ILL_ARRAY_LANES;
  localparam int ACC_W = `ILL_ACC_W;
  localparam int WORD_W = `ILL_WORD_W;
  localparam int WORD_SAMPLES = `ILL_WORD_SAMPLES;
  localparam int SEARCH_WORDS = `ILL_SEARCH_WORDS;
  localparam int REF_WORDS = `ILL_REF_WORDS;
  localparam int SEARCH_READ_W = `ILL_SEARCH_READ_WORDS * WORD_W;
  localparam int REF_READ_W = `ILL_REF_READ_WORDS * WORD_W;
  localparam int MAX_KA = `ILL_MAX_KA;
  localparam int MAX_KL = `ILL_MAX_KL;
  localparam int MAX_SA = `ILL_MAX_SA;
  localparam int MAX_SL = `ILL_MAX_SL;
  localparam int INDEX_MOD = 1 << 14;
  localparam int FILL_PATTERNS = 6;
  localparam int FILL_RANDOM = 0;
  localparam int FILL_EXTREME = 2;
  localparam int FILL_ZERO = 3;
  localparam int RESULT_CORR = 0;
  localparam int RESULT_ENERGY = 1;
  localparam int RESULT_KERNEL_ENERGY = 2;
  localparam int WATCHDOG_CYCLES = 60000;
  localparam int CYCLE_LIMIT = 4000000;
  localparam int REPORT_LIMIT = 40;
  localparam int QUIET_CYCLES = 40;
  localparam int LONG_STALL_CYCLES = 5000;

  import "DPI-C" function void corr_ref_init(input int seed);
  import "DPI-C" function void corr_ref_fill(
    input int search,
    input int half,
    input int pattern
  );
  import "DPI-C" function void corr_ref_word(
    input int search,
    input int half,
    input int addr,
    output bit [WORD_W-1:0] word
  );
  import "DPI-C" function void corr_ref_group(
    input int half,
    input int ref_word,
    input int ref_offset,
    input int ref_pitch,
    input int ka,
    input int kl,
    input int search_word,
    input int search_offset,
    input int search_pitch,
    input int axial_from_lo,
    input int lateral_from_lo
  );
  import "DPI-C" function longint corr_ref_result(
    input int kind,
    input int lane
  );

  typedef struct {
    int index;
    int half;
    int ref_word;
    int ref_offset;
    int ref_pitch;
    int ka;
    int kl;
    int search_word;
    int search_offset;
    int search_pitch;
    int a_lo;
    int a_hi;
    int l_lo;
    int l_hi;
    int centre_a;
    int centre_l;
    bit empty;
    bit tile_last;
  } kernel_t;

  typedef struct packed {
    logic [`ILL_GH_W-1:0] header;
    logic [`ILL_KS_W-1:0] kernel;
    logic [LANES*ACC_W-1:0] corr;
    logic [LANES*ACC_W-1:0] energy;
    logic [ACC_W-1:0] kernel_energy;
  } group_t;

  // Clock and reset
  logic aclk = 1'b0;
  logic aresetn = 1'b0;
  logic job_flush = 1'b0;

  always #1 aclk = ~aclk;

  // Unit ports
  logic s_kdesc_valid = 1'b0;
  logic s_kdesc_ready;
  logic [`ILL_KD_W-1:0] s_kdesc_data = '0;
  logic tile_rd_valid;
  logic tile_rd_advance;
  logic tile_rd_half;
  logic [`ILL_SEARCH_ADDR_W-1:0] tile_rd_search_addr;
  logic [`ILL_REF_ADDR_W-1:0] tile_rd_ref_addr;
  logic [SEARCH_READ_W-1:0] tile_rd_search_data;
  logic [REF_READ_W-1:0] tile_rd_ref_data;
  logic m_group_valid;
  logic m_group_ready = 1'b0;
  logic [`ILL_GH_W-1:0] m_group_header;
  logic [`ILL_KS_W-1:0] m_group_kernel;
  logic [LANES*ACC_W-1:0] m_group_corr;
  logic [LANES*ACC_W-1:0] m_group_energy;
  logic [ACC_W-1:0] m_group_kernel_energy;
  logic tile_release;
  logic tile_release_half;
  logic array_busy;

  ill_ste_corr #(
      .LANES(LANES)
  ) u_dut (
      .aclk(aclk),
      .aresetn(aresetn),
      .job_flush(job_flush),
      .s_kdesc_valid(s_kdesc_valid),
      .s_kdesc_ready(s_kdesc_ready),
      .s_kdesc_data(s_kdesc_data),
      .tile_rd_valid(tile_rd_valid),
      .tile_rd_advance(tile_rd_advance),
      .tile_rd_half(tile_rd_half),
      .tile_rd_search_addr(tile_rd_search_addr),
      .tile_rd_ref_addr(tile_rd_ref_addr),
      .tile_rd_search_data(tile_rd_search_data),
      .tile_rd_ref_data(tile_rd_ref_data),
      .m_group_valid(m_group_valid),
      .m_group_ready(m_group_ready),
      .m_group_header(m_group_header),
      .m_group_kernel(m_group_kernel),
      .m_group_corr(m_group_corr),
      .m_group_energy(m_group_energy),
      .m_group_kernel_energy(m_group_kernel_energy),
      .tile_release(tile_release),
      .tile_release_half(tile_release_half),
      .array_busy(array_busy)
  );

  // Scoreboard state
  group_t expected_groups[$];
  int passed = 0;
  int failed = 0;
  int reported = 0;
  int cycle = 0;
  int last_progress = 0;
  int groups_received = 0;
  int descriptors_sent = 0;
  int kernel_count = 0;
  int phase_kernels = 0;
  int phase_groups = 0;
  int next_index = 0;
  longint expected_beats = 0;
  longint busy_count = 0;
  int releases_expected = 0;
  int releases_seen = 0;
  int tiles_pending[2] = '{0, 0};
  bit half_free[2] = '{1'b1, 1'b1};
  bit half_open[2] = '{1'b0, 1'b0};
  int ready_percent = 100;
  int stall_left = 0;
  int gap_percent = 0;
  bit watch_quiet = 1'b0;
  int advance_low_cycles = 0;
  int stalled_group_cycles = 0;
  string phase_name = "reset";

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

  // Read the tile buffer model
  function automatic logic [SEARCH_READ_W-1:0] read_search(logic half, int addr);
    logic [SEARCH_READ_W-1:0] data;
    bit [WORD_W-1:0] word;
    for (int k = 0; k < `ILL_SEARCH_READ_WORDS; k++) begin
      corr_ref_word(1, int'(half), (addr + k) % SEARCH_WORDS, word);
      data[k*WORD_W+:WORD_W] = word;
    end
    return data;
  endfunction

  function automatic logic [REF_READ_W-1:0] read_ref(logic half, int addr);
    logic [REF_READ_W-1:0] data;
    bit [WORD_W-1:0] word;
    for (int k = 0; k < `ILL_REF_READ_WORDS; k++) begin
      corr_ref_word(0, int'(half), (addr + k) % REF_WORDS, word);
      data[k*WORD_W+:WORD_W] = word;
    end
    return data;
  endfunction

  function automatic logic [SEARCH_READ_W-1:0] random_bits();
    logic [SEARCH_READ_W-1:0] data;
    for (int k = 0; k < SEARCH_READ_W / 32; k++) begin
      data[k*32+:32] = $urandom;
    end
    return data;
  endfunction

  // Tile buffer read pipeline
  logic [SEARCH_READ_W-1:0] search_stage;
  logic [SEARCH_READ_W-1:0] search_out;
  logic [REF_READ_W-1:0] ref_stage;
  logic [REF_READ_W-1:0] ref_out;
  logic [SEARCH_READ_W-1:0] filler;

  always @(posedge aclk) begin
    if (tile_rd_advance) begin
      if (tile_rd_valid) begin
        search_stage <= read_search(tile_rd_half, int'(tile_rd_search_addr));
        ref_stage <= read_ref(tile_rd_half, int'(tile_rd_ref_addr));
      end else begin
        filler = random_bits();
        search_stage <= filler;
        ref_stage <= filler[REF_READ_W-1:0];
      end
      search_out <= search_stage;
      ref_out <= ref_stage;
    end
  end

  assign tile_rd_search_data = search_out;
  assign tile_rd_ref_data = ref_out;

  // Drive group backpressure
  always @(posedge aclk) begin
    cycle <= cycle + 1;
    if (!aresetn) begin
      m_group_ready <= 1'b0;
    end else if (stall_left > 0) begin
      m_group_ready <= 1'b0;
      stall_left--;
    end else begin
      m_group_ready <= ($urandom_range(0, 99) < ready_percent);
    end
  end

  // Pack a kernel descriptor
  function automatic logic [`ILL_KD_W-1:0] pack_descriptor(kernel_t k);
    logic [`ILL_KD_W-1:0] kd = '0;
    kd[`ILL_KD_INDEX] = `ILL_KERNEL_IDX_W'(k.index);
    kd[`ILL_KD_HALF] = k.half[0];
    kd[`ILL_KD_REF_WORD] = `ILL_REF_ADDR_W'(k.ref_word);
    kd[`ILL_KD_REF_OFFSET] = k.ref_offset[3:0];
    kd[`ILL_KD_REF_PITCH] = `ILL_PITCH_W'(k.ref_pitch);
    kd[`ILL_KD_KA] = `ILL_KA_W'(k.ka);
    kd[`ILL_KD_KL] = `ILL_KL_W'(k.kl);
    kd[`ILL_KD_SEARCH_WORD] = `ILL_SEARCH_ADDR_W'(k.search_word);
    kd[`ILL_KD_SEARCH_OFFSET] = k.search_offset[3:0];
    kd[`ILL_KD_SEARCH_PITCH] = `ILL_PITCH_W'(k.search_pitch);
    kd[`ILL_KD_A_LO] = `ILL_LAG_A_W'(k.a_lo);
    kd[`ILL_KD_A_HI] = `ILL_LAG_A_W'(k.a_hi);
    kd[`ILL_KD_L_LO] = `ILL_LAG_L_W'(k.l_lo);
    kd[`ILL_KD_L_HI] = `ILL_LAG_L_W'(k.l_hi);
    kd[`ILL_KD_CENTRE_A] = `ILL_CENTRE_A_W'(k.centre_a);
    kd[`ILL_KD_CENTRE_L] = `ILL_CENTRE_L_W'(k.centre_l);
    kd[`ILL_KD_EMPTY] = k.empty;
    kd[`ILL_KD_TILE_LAST] = k.tile_last;
    return kd;
  endfunction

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

  function automatic int chunks_of(int ka);
    return (ka + WORD_SAMPLES - 1) / WORD_SAMPLES;
  endfunction

  // Build a kernel and place it in the tile buffers
  function automatic kernel_t make_kernel(int ka, int kl, int a_lo, int a_hi, int l_lo, int l_hi,
                                          int ref_offset, int search_offset, bit empty);
    kernel_t k;
    int line_words;
    int span;
    int lines;
    k.index = 0;
    k.half = 0;
    k.tile_last = 1'b0;
    k.ka = ka;
    k.kl = kl;
    k.empty = empty;
    k.a_lo = empty ? 0 : a_lo;
    k.a_hi = empty ? 0 : a_hi;
    k.l_lo = empty ? 0 : l_lo;
    k.l_hi = empty ? 0 : l_hi;
    k.centre_a = $urandom_range(0, 4095);
    k.centre_l = $urandom_range(0, 63);
    k.ref_offset = ref_offset;
    k.search_offset = search_offset;

    line_words = chunks_of(ref_offset + ka);
    k.ref_pitch = line_words + $urandom_range(0, 2);
    if (kl * k.ref_pitch > REF_WORDS) k.ref_pitch = line_words;
    span = (kl - 1) * k.ref_pitch + line_words;
    k.ref_word = $urandom_range(0, REF_WORDS - span);

    lines = kl + k.l_hi - k.l_lo;
    line_words = chunks_of(search_offset + k.a_hi - k.a_lo + ka);
    k.search_pitch = line_words + $urandom_range(0, 2);
    if (lines * k.search_pitch > SEARCH_WORDS) k.search_pitch = line_words;
    span = (lines - 1) * k.search_pitch + line_words;
    k.search_word = $urandom_range(0, SEARCH_WORDS - span);
    return k;
  endfunction

  // Draw a legal random kernel within a beat budget
  function automatic kernel_t random_kernel(int beat_budget);
    int ka;
    int kl;
    int a_lo;
    int a_hi;
    int l_lo;
    int l_hi;
    int choice;
    int groups;
    choice = $urandom_range(0, 99);
    if (choice < 25) ka = $urandom_range(1, 24);
    else if (choice < 65) ka = $urandom_range(8, 96);
    else if (choice < 85) ka = $urandom_range(97, MAX_KA);
    else ka = WORD_SAMPLES * $urandom_range(1, MAX_KA / WORD_SAMPLES);
    kl   = $urandom_range(1, MAX_KL);
    a_lo = int'($urandom_range(0, 2 * MAX_SA)) - MAX_SA;
    a_hi = a_lo + int'($urandom_range(0, MAX_SA - a_lo));
    l_lo = int'($urandom_range(0, 2 * MAX_SL)) - MAX_SL;
    l_hi = l_lo + int'($urandom_range(0, MAX_SL - l_lo));

    // Shrink ranges until the kernel fits its budget
    forever begin
      groups = (l_hi - l_lo + 1) * ((a_hi - a_lo) / LANES + 1);
      if (groups * kl * chunks_of(ka) <= beat_budget) break;
      if (l_hi > l_lo) l_hi--;
      else if (a_hi - a_lo >= LANES) a_hi -= LANES;
      else if (kl > 1) kl--;
      else if (ka > WORD_SAMPLES) ka -= WORD_SAMPLES;
      else break;
    end
    return make_kernel(
        ka, kl, a_lo, a_hi, l_lo, l_hi, $urandom_range(0, 15), $urandom_range(0, 15), 1'b0
    );
  endfunction

  // Queue the expected groups of one kernel
  function automatic void push_group(kernel_t k, int a0, int l, logic [LANES-1:0] mask, bit first,
                                     bit last, bit row_last);
    group_t g;
    g.header = '0;
    g.header[`ILL_GH_LAG_A] = `ILL_LAG_A_W'(a0);
    g.header[`ILL_GH_LAG_L] = `ILL_LAG_L_W'(l);
    g.header[`ILL_GH_MASK] = mask;
    g.header[`ILL_GH_FIRST] = first;
    g.header[`ILL_GH_LAST] = last;
    g.header[`ILL_GH_ROW_LAST] = row_last;
    g.kernel = pack_sideband(k);
    corr_ref_group(k.half, k.ref_word, k.ref_offset, k.ref_pitch, k.ka, k.kl, k.search_word,
                   k.search_offset, k.search_pitch, a0 - k.a_lo, l - k.l_lo);
    for (int n = 0; n < LANES; n++) begin
      g.corr[n*ACC_W+:ACC_W]   = ACC_W'(corr_ref_result(RESULT_CORR, n));
      g.energy[n*ACC_W+:ACC_W] = ACC_W'(corr_ref_result(RESULT_ENERGY, n));
    end
    g.kernel_energy = ACC_W'(corr_ref_result(RESULT_KERNEL_ENERGY, 0));
    expected_groups.push_back(g);
    expected_beats += k.kl * chunks_of(k.ka);
  endfunction

  function automatic void push_groups(kernel_t k);
    logic [LANES-1:0] mask;
    bit row_last;
    if (k.empty) begin
      push_group(k, 0, 0, '0, 1'b1, 1'b1, 1'b1);
      return;
    end
    for (int l = k.l_lo; l <= k.l_hi; l++) begin
      for (int a0 = k.a_lo; a0 <= k.a_hi; a0 += LANES) begin
        for (int n = 0; n < LANES; n++) mask[n] = (a0 + n <= k.a_hi);
        row_last = (a0 + LANES > k.a_hi);
        push_group(k, a0, l, mask, (l == k.l_lo) && (a0 == k.a_lo), row_last && (l == k.l_hi),
                   row_last);
      end
    end
  endfunction

  // Present queued descriptors with the valid/ready handshake
  // One process owns valid, because Verilator misordered two same-step assignments from a task.
  kernel_t descriptor_queue[$];
  kernel_t presented;
  int gap_left = 0;

  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      s_kdesc_valid <= 1'b0;
    end else begin
      if (s_kdesc_valid && s_kdesc_ready) begin
        if (presented.tile_last) tiles_pending[presented.half]++;
        descriptors_sent++;
        last_progress = cycle;
      end
      if (!s_kdesc_valid || s_kdesc_ready) begin
        if (gap_left == 0 && descriptor_queue.size() != 0 && $urandom_range(
                0, 99
            ) < gap_percent) begin
          gap_left = $urandom_range(1, 6);
        end
        if (gap_left == 0 && descriptor_queue.size() != 0) begin
          presented = descriptor_queue.pop_front();
          s_kdesc_data  <= pack_descriptor(presented);
          s_kdesc_valid <= 1'b1;
        end else begin
          if (gap_left > 0) gap_left--;
          s_kdesc_data  <= `ILL_KD_W'({$urandom, $urandom, $urandom, $urandom});
          s_kdesc_valid <= 1'b0;
        end
      end
    end
  end

  // Fill a free half and send one tile of kernels into it
  task automatic run_tile(kernel_t kernels[$], int half, int ref_pattern, int search_pattern);
    while (!half_free[half]) @(posedge aclk);
    corr_ref_fill(1, half, search_pattern);
    corr_ref_fill(0, half, ref_pattern);
    half_free[half] = 1'b0;
    half_open[half] = 1'b1;
    releases_expected++;
    foreach (kernels[i]) begin
      kernel_t k = kernels[i];
      k.half = half;
      k.index = next_index;
      k.tile_last = (i == kernels.size() - 1);
      next_index = (next_index + 1) % INDEX_MOD;
      kernel_count++;
      push_groups(k);
      descriptor_queue.push_back(k);
    end
  endtask

  function automatic int random_pattern();
    int choice = $urandom_range(0, 99);
    if (choice < 60) return FILL_RANDOM;
    return $urandom_range(0, FILL_PATTERNS - 1);
  endfunction

  // Wait for every group, then check the counts
  task automatic drain();
    while (expected_groups.size() != 0 || descriptor_queue.size() != 0) @(posedge aclk);
    repeat (QUIET_CYCLES) @(posedge aclk);
    if (busy_count != expected_beats) begin
      fail($sformatf("array_busy counted %0d cycles, expected %0d beats", busy_count, expected_beats
           ));
    end else begin
      passed++;
    end
    if (releases_seen != releases_expected || tiles_pending[0] != 0 || tiles_pending[1] != 0) begin
      fail($sformatf(
           "tile_release seen %0d times, expected %0d (pending %0d, %0d)",
           releases_seen,
           releases_expected,
           tiles_pending[0],
           tiles_pending[1]
           ));
    end else begin
      passed++;
    end
    $display("[%0s] done at cycle %0d: %0d kernels, %0d groups, %0d beats, %0d passed, %0d failed",
             phase_name, cycle, kernel_count - phase_kernels, groups_received - phase_groups,
             expected_beats, passed, failed);
    busy_count = 0;
    expected_beats = 0;
    releases_seen = 0;
    releases_expected = 0;
  endtask

  function automatic string lag_text(int a, int l);
    return $sformatf("(%0d, %0d)", a, l);
  endfunction

  // Compare one output group with the head of the queue
  function automatic void check_group();
    group_t g;
    int a0;
    int l;
    int index;
    logic [LANES-1:0] mask;
    bit ok = 1'b1;
    if (expected_groups.size() == 0) begin
      fail($sformatf(
           "unexpected group, kernel %0d lag (%0d, %0d)",
           m_group_kernel[`ILL_KS_INDEX],
           $signed(
               m_group_header[`ILL_GH_LAG_A]
           ),
           $signed(
               m_group_header[`ILL_GH_LAG_L]
           )
           ));
      return;
    end
    g = expected_groups.pop_front();
    a0 = int'($signed(g.header[`ILL_GH_LAG_A]));
    l = int'($signed(g.header[`ILL_GH_LAG_L]));
    index = int'(g.kernel[`ILL_KS_INDEX]);
    if (m_group_header !== g.header) begin
      ok = 1'b0;
      fail($sformatf(
           "kernel %0d group %0s header: expected a0 %0d l %0d mask %h flags %b, got a0 %0d l %0d mask %h flags %b",
           index,
           lag_text(
               a0, l
           ),
           a0,
           l,
           g.header[`ILL_GH_MASK],
           g.header[`ILL_GH_ROW_LAST:`ILL_GH_FIRST],
           $signed(
               m_group_header[`ILL_GH_LAG_A]
           ),
           $signed(
               m_group_header[`ILL_GH_LAG_L]
           ),
           m_group_header[`ILL_GH_MASK],
           m_group_header[`ILL_GH_ROW_LAST:`ILL_GH_FIRST]
           ));
    end
    if (m_group_kernel !== g.kernel) begin
      ok = 1'b0;
      fail($sformatf(
           "kernel %0d group %0s sideband: expected %h, got %h",
           index,
           lag_text(
               a0, l
           ),
           g.kernel,
           m_group_kernel
           ));
    end
    if (m_group_kernel_energy !== g.kernel_energy) begin
      ok = 1'b0;
      fail($sformatf(
           "kernel %0d group %0s Ek: expected %0d, got %0d",
           index,
           lag_text(
               a0, l
           ),
           g.kernel_energy,
           m_group_kernel_energy
           ));
    end
    mask = g.header[`ILL_GH_MASK];
    for (int n = 0; n < LANES; n++) begin
      if (!mask[n]) continue;
      if (m_group_corr[n*ACC_W+:ACC_W] !== g.corr[n*ACC_W+:ACC_W]) begin
        ok = 1'b0;
        fail($sformatf(
             "kernel %0d lag %0s C: expected %0d, got %0d",
             index,
             lag_text(
                 a0 + n, l
             ),
             $signed(
                 g.corr[n*ACC_W+:ACC_W]
             ),
             $signed(
                 m_group_corr[n*ACC_W+:ACC_W]
             )
             ));
      end
      if (m_group_energy[n*ACC_W+:ACC_W] !== g.energy[n*ACC_W+:ACC_W]) begin
        ok = 1'b0;
        fail($sformatf(
             "kernel %0d lag %0s E: expected %0d, got %0d",
             index,
             lag_text(
                 a0 + n, l
             ),
             $signed(
                 g.energy[n*ACC_W+:ACC_W]
             ),
             $signed(
                 m_group_energy[n*ACC_W+:ACC_W]
             )
             ));
      end
    end
    if (ok) passed++;
  endfunction

  // Monitor outputs, releases and reads
  logic   held_valid = 1'b0;
  group_t held_group;

  always @(posedge aclk) begin
    if (aresetn && !job_flush) begin
      if (held_valid) begin
        if (!m_group_valid) begin
          fail("m_group_valid dropped before ready");
        end else if ({m_group_header, m_group_kernel, m_group_corr, m_group_energy,
                      m_group_kernel_energy} !== held_group) begin
          fail("group payload changed while stalled");
        end
      end
      held_valid <= m_group_valid && !m_group_ready;
      held_group <= {
        m_group_header, m_group_kernel, m_group_corr, m_group_energy, m_group_kernel_energy
      };

      if (m_group_valid && m_group_ready) begin
        check_group();
        groups_received++;
        last_progress = cycle;
        if (groups_received % 2000 == 0) begin
          $display("[%0s] cycle %0d: %0d groups checked, %0d failed", phase_name, cycle,
                   groups_received, failed);
        end
      end

      if (tile_rd_valid && tile_rd_advance && !half_open[tile_rd_half]) begin
        fail($sformatf(
             "read of half %0d (search %0d, ref %0d) after its release or flush",
             tile_rd_half,
             tile_rd_search_addr,
             tile_rd_ref_addr
             ));
      end

      if (tile_release) begin
        if (tiles_pending[tile_release_half] == 0) begin
          fail($sformatf(
               "tile_release of half %0d with no tile-last descriptor pending", tile_release_half));
        end else begin
          tiles_pending[tile_release_half]--;
          releases_seen++;
          half_open[tile_release_half] = 1'b0;
          half_free[tile_release_half] = 1'b1;
        end
      end

      if (array_busy) busy_count++;
      if (!tile_rd_advance) advance_low_cycles++;
      if (m_group_valid && !m_group_ready) stalled_group_cycles++;

      if (watch_quiet && (m_group_valid || tile_release || array_busy)) begin
        fail($sformatf(
             "activity after flush: valid %b release %b busy %b",
             m_group_valid,
             tile_release,
             array_busy
             ));
      end
    end else begin
      held_valid <= 1'b0;
    end
  end

  // Stop a hung run
  always @(posedge aclk) begin
    if (aresetn && (cycle - last_progress > WATCHDOG_CYCLES || cycle > CYCLE_LIMIT)) begin
      fail($sformatf(
           "watchdog at cycle %0d: %0d groups outstanding, last progress at %0d",
           cycle,
           expected_groups.size(),
           last_progress
           ));
      finish_run();
    end
  end

  function automatic void finish_run();
    if (expected_groups.size() != 0) begin
      fail($sformatf("%0d groups never arrived", expected_groups.size()));
    end
    $display("coverage: %0d kernels, %0d groups, %0d descriptors", kernel_count, groups_received,
             descriptors_sent);
    $display("coverage: read pipeline held %0d cycles, group output stalled %0d cycles",
             advance_low_cycles, stalled_group_cycles);
    $display("%0d passed, %0d failed", passed, failed);
`ifdef VERILATOR
    if (failed != 0) $fatal(1);
`endif
    $finish;
  endfunction

  // Run a list of tiles alternating between the halves
  task automatic run_random_tiles(int tiles, int max_kernels, int beat_budget);
    kernel_t kernels[$];
    for (int t = 0; t < tiles; t++) begin
      kernels.delete();
      repeat ($urandom_range(
          1, max_kernels
      )) begin
        if ($urandom_range(0, 99) < 8) begin
          kernels.push_back(make_kernel(
                            $urandom_range(
                                1, MAX_KA
                            ),
                            $urandom_range(
                                1, MAX_KL
                            ),
                            0,
                            0,
                            0,
                            0,
                            $urandom_range(
                                0, 15
                            ),
                            $urandom_range(
                                0, 15
                            ),
                            1'b1
                            ));
        end else begin
          kernels.push_back(random_kernel(beat_budget));
        end
      end
      run_tile(kernels, t % 2, random_pattern(), random_pattern());
    end
  endtask

  function automatic void start_phase(string name, int ready, int gaps);
    phase_name = name;
    ready_percent = ready;
    gap_percent = gaps;
    phase_kernels = kernel_count;
    phase_groups = groups_received;
    $display("[%0s] start at cycle %0d", name, cycle);
  endfunction

  // Test sequence
  initial begin
    kernel_t kernels[$];
    int failed_before;

    corr_ref_init(int'($urandom));

    // Reset on the falling edge
    repeat (5) @(negedge aclk);
    aresetn = 1'b1;
    @(posedge aclk);
    last_progress = cycle;

    // Random geometry with random backpressure
    start_phase("random", 70, 20);
    run_random_tiles(800, 5, 1500);
    drain();

    // One-beat groups over the full search range, long stall in the middle
    start_phase("one_beat", 50, 0);
    for (int t = 0; t < 4; t++) begin
      kernels.delete();
      repeat (3) begin
        kernels.push_back(make_kernel(
                          8,
                          1,
                          -MAX_SA,
                          MAX_SA,
                          -MAX_SL,
                          MAX_SL,
                          $urandom_range(
                              0, 15
                          ),
                          $urandom_range(
                              0, 15
                          ),
                          1'b0
                          ));
      end
      run_tile(kernels, t % 2, FILL_RANDOM, FILL_RANDOM);
      if (t == 0) begin
        while (groups_received - phase_groups < 100) @(posedge aclk);
        stall_left = LONG_STALL_CYCLES;
      end
    end
    drain();

    // One-beat groups at full rate
    start_phase("one_beat_full_rate", 100, 0);
    for (int t = 0; t < 2; t++) begin
      kernels.delete();
      repeat (2) begin
        kernels.push_back(make_kernel(
                          8,
                          1,
                          -MAX_SA,
                          MAX_SA,
                          -MAX_SL,
                          MAX_SL,
                          $urandom_range(
                              0, 15
                          ),
                          $urandom_range(
                              0, 15
                          ),
                          1'b0
                          ));
      end
      run_tile(kernels, t % 2, FILL_EXTREME, FILL_RANDOM);
    end
    drain();

    // Largest kernel over the full search range, then short axial ranges
    start_phase("largest", 80, 0);
    kernels.delete();
    kernels.push_back(make_kernel(MAX_KA, MAX_KL, -MAX_SA, MAX_SA, -MAX_SL, MAX_SL, 15, 15, 1'b0));
    kernels.push_back(make_kernel(MAX_KA, MAX_KL, -5, 5, -MAX_SL, MAX_SL, 1, 14, 1'b0));
    run_tile(kernels, 0, FILL_EXTREME, FILL_EXTREME);
    kernels.delete();
    kernels.push_back(make_kernel(MAX_KA, MAX_KL, 40, 64, -2, 0, 7, 0, 1'b0));
    run_tile(kernels, 1, FILL_RANDOM, FILL_RANDOM);
    drain();

    // Every reference and search offset with partial chunks
    start_phase("offsets", 75, 10);
    for (int t = 0; t < 4; t++) begin
      kernels.delete();
      for (int i = 0; i < 8; i++) begin
        automatic int offset = t * 4 + i / 2;
        if (i % 2 == 0) begin
          kernels.push_back(make_kernel(
                            1 + $urandom_range(
                                0, 46
                            ),
                            $urandom_range(
                                1, 3
                            ),
                            int'($urandom_range(
                                0, 40
                            )) - 20,
                            $urandom_range(
                                20, 40
                            ),
                            -1,
                            0,
                            offset,
                            $urandom_range(
                                0, 15
                            ),
                            1'b0
                            ));
        end else begin
          kernels.push_back(make_kernel(
                            1 + $urandom_range(
                                0, 46
                            ),
                            $urandom_range(
                                1, 3
                            ),
                            int'($urandom_range(
                                0, 40
                            )) - 20,
                            $urandom_range(
                                20, 40
                            ),
                            0,
                            1,
                            $urandom_range(
                                0, 15
                            ),
                            offset,
                            1'b0
                            ));
        end
      end
      run_tile(kernels, t % 2, random_pattern(), random_pattern());
    end
    drain();

    // Partial chunks of every length
    start_phase("partial", 90, 0);
    for (int t = 0; t < 4; t++) begin
      kernels.delete();
      for (int i = 1; i <= 16; i++) begin
        automatic int ka = (t * 16 + i) % 40 + 1;
        kernels.push_back(make_kernel(
                          ka,
                          $urandom_range(
                              1, 2
                          ),
                          -MAX_SA + t,
                          -MAX_SA + t + 20,
                          MAX_SL - 1,
                          MAX_SL,
                          $urandom_range(
                              0, 15
                          ),
                          $urandom_range(
                              0, 15
                          ),
                          1'b0
                          ));
      end
      run_tile(kernels, t % 2, FILL_RANDOM, FILL_RANDOM);
    end
    drain();

    // Empty kernels mixed with ordinary ones, Ek still checked
    start_phase("empty", 60, 30);
    for (int t = 0; t < 6; t++) begin
      kernels.delete();
      for (int i = 0; i < 6; i++) begin
        if ((i + t) % 3 != 0) begin
          kernels.push_back(make_kernel(
                            $urandom_range(
                                1, MAX_KA
                            ),
                            $urandom_range(
                                1, MAX_KL
                            ),
                            0,
                            0,
                            0,
                            0,
                            $urandom_range(
                                0, 15
                            ),
                            $urandom_range(
                                0, 15
                            ),
                            1'b1
                            ));
        end else begin
          kernels.push_back(random_kernel(300));
        end
      end
      run_tile(kernels, t % 2, (t == 2) ? FILL_ZERO : random_pattern(),
               (t == 3) ? FILL_ZERO : random_pattern());
    end
    kernels.delete();
    kernels.push_back(make_kernel(MAX_KA, MAX_KL, 0, 0, 0, 0, 15, 15, 1'b1));
    run_tile(kernels, 0, FILL_EXTREME, FILL_EXTREME);
    drain();

    // Back-to-back descriptors in both halves at full rate
    start_phase("back_to_back", 100, 0);
    for (int t = 0; t < 40; t++) begin
      kernels.delete();
      repeat ($urandom_range(2, 5)) kernels.push_back(random_kernel(60));
      run_tile(kernels, t % 2, random_pattern(), random_pattern());
    end
    drain();

    // Long stalls of the group stream
    start_phase("long_stall", 30, 0);
    for (int t = 0; t < 4; t++) begin
      kernels.delete();
      repeat (3) kernels.push_back(random_kernel(400));
      run_tile(kernels, t % 2, random_pattern(), random_pattern());
      stall_left = LONG_STALL_CYCLES / 2 + $urandom_range(0, LONG_STALL_CYCLES);
    end
    drain();

    // Flush in the middle of a kernel, then resume
    start_phase("flush", 70, 0);
    kernels.delete();
    repeat (3) kernels.push_back(make_kernel(40, 2, -30, 30, -3, 3, 5, 9, 1'b0));
    run_tile(kernels, 0, FILL_RANDOM, FILL_RANDOM);
    while (descriptor_queue.size() != 0 || groups_received - phase_groups < 10) @(posedge aclk);
    stall_left = 3;
    @(posedge aclk);
    job_flush <= 1'b1;
    @(posedge aclk);
    job_flush <= 1'b0;
    expected_groups.delete();
    half_free = '{1'b1, 1'b1};
    half_open = '{1'b0, 1'b0};
    tiles_pending = '{0, 0};
    releases_expected = 0;
    releases_seen = 0;
    @(posedge aclk);
    busy_count = 0;
    expected_beats = 0;
    failed_before = failed;
    watch_quiet = 1'b1;
    repeat (QUIET_CYCLES) @(posedge aclk);
    watch_quiet = 1'b0;
    if (failed == failed_before) passed++;
    for (int t = 0; t < 3; t++) begin
      kernels.delete();
      repeat (2) kernels.push_back(random_kernel(200));
      run_tile(kernels, t % 2, random_pattern(), random_pattern());
    end
    drain();

    finish_run();
  end

endmodule
