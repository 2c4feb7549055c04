// Tap array unit testbench

`include "ill_pwb_defs.vh"

module tb_pwb_taps;

  localparam int CHANNELS = `ILL_PWB_CHANNELS;
  localparam int GENERATORS = `ILL_PWB_GENERATORS;
  localparam int BANKS = `ILL_PWB_BANKS;
  localparam int POS_W = `ILL_PWB_POS_W;
  localparam int RX_W = `ILL_PWB_RX64_W;
  localparam int WEIGHT_W = `ILL_PWB_WEIGHT_W;
  localparam int SUM_W = `ILL_PWB_LANE_SUM_W;
  localparam int WORD_W = `ILL_PWB_WORD_W;
  localparam int HALF_SAMPLES = `ILL_PWB_HALF_SAMPLES;
  localparam int CHAN_WORDS = `ILL_PWB_CHAN_WORDS;
  localparam int WORD_SAMPLES = `ILL_PWB_WORD_SAMPLES;
  localparam int APOD_ENTRIES = `ILL_PWB_APOD_ENTRIES;
  localparam int REPORT_LIMIT = 40;
  localparam int WATCHDOG_CYCLES = 20000;
  localparam int QUIET_CYCLES = 40;
  localparam int DRAW_ATTEMPTS = 10000;

  // Pass start cost the array must meet with rows waiting and the half filled
  localparam int START_LIMIT = 30;

  // Clock and reset
  logic aclk = 1'b0;
  logic aresetn = 1'b0;
  logic job_flush = 1'b0;

  always #1 aclk = ~aclk;

  // Unit ports
  logic [`ILL_PWB_CFG_W-1:0] cfg = '0;
  logic chw_valid = 1'b0;
  logic chw_half = 1'b0;
  logic [`ILL_PWB_CHANNEL_W-1:0] chw_channel = '0;
  logic [`ILL_PWB_WORD_IDX_W-1:0] chw_word = '0;
  logic [WORD_W-1:0] chw_data = '0;
  logic s_row_valid = 1'b0;
  logic s_row_ready;
  logic [POS_W-1:0] s_row_base0 = '0;
  logic [POS_W-1:0] s_row_base1 = '0;
  logic [GENERATORS*RX_W-1:0] s_row_rx = '0;
  logic [GENERATORS*WEIGHT_W-1:0] s_row_weight = '0;
  logic s_row_first = 1'b0;
  logic s_row_last = 1'b0;
  logic s_row_half = 1'b0;
  logic s_row_half_last = 1'b0;
  logic s_row_lane1 = 1'b0;
  logic [1:0] half_filled = 2'b00;
  logic [1:0] half_release;
  logic rd_half;
  logic [BANKS-1:0] rd_en;
  logic [BANKS*`ILL_PWB_BANK_ADDR_W-1:0] rd_addr;
  logic [BANKS*WORD_W-1:0] rd_data;
  logic m_sum_valid;
  logic m_sum_ready = 1'b0;
  logic [SUM_W-1:0] m_sum0;
  logic [SUM_W-1:0] m_sum1;
  logic m_sum_last;
  logic count_busy;
  logic count_start;
  logic count_stall;
  logic pass_valid = 1'b0;
  logic [`ILL_PWB_PD_W-1:0] pass_data = '0;

  ill_pwb_chbuf u_chbuf (
      .aclk(aclk),
      .aresetn(aresetn),
      .s_chw_valid(chw_valid),
      .s_chw_half(chw_half),
      .s_chw_channel(chw_channel),
      .s_chw_word(chw_word),
      .s_chw_data(chw_data),
      .rd_half(rd_half),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  ill_pwb_taps u_taps (
      .aclk(aclk),
      .aresetn(aresetn),
      .cfg(cfg),
      .cfg_apod('0),
      .job_flush(job_flush),
      .s_row_valid(s_row_valid),
      .s_row_ready(s_row_ready),
      .s_row_base0(s_row_base0),
      .s_row_base1(s_row_base1),
      .s_row_rx(s_row_rx),
      .s_row_weight(s_row_weight),
      .s_row_first(s_row_first),
      .s_row_last(s_row_last),
      .s_row_half(s_row_half),
      .s_row_half_last(s_row_half_last),
      .s_row_lane1(s_row_lane1),
      .half_filled(half_filled),
      .half_release(half_release),
      .rd_half(rd_half),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .m_sum_valid(m_sum_valid),
      .m_sum_ready(m_sum_ready),
      .m_sum0(m_sum0),
      .m_sum1(m_sum1),
      .m_sum_last(m_sum_last),
      .count_busy(count_busy),
      .count_start(count_start),
      .count_stall(count_stall)
  );

  // Half ownership and tap positions, as the top level checks them
  ill_pwb_chbuf_checker u_chbuf_checker (
      .aclk(aclk),
      .aresetn(aresetn),
      .job_flush(job_flush),
      .chw_valid(chw_valid),
      .chw_half(chw_half),
      .chw_channel(chw_channel),
      .chw_word(chw_word),
      .rd_half(rd_half),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .half_filled(half_filled),
      .half_release(half_release),
      .samples(cfg[`ILL_PWB_CFG_SAMPLES]),
      .pass_valid(pass_valid),
      .pass_ready(1'b1),
      .pass_data(pass_data),
      .row_go(u_taps.go),
      .row_start(u_taps.row_start),
      .row_target(u_taps.target),
      .row_need(u_taps.need)
  );

  // Where a band's centre channel starts in the recording
  typedef enum {
    ANYWHERE,
    EDGES,
    BELOW_ZERO,
    PAST_END
  } place_t;

  // One band of one angle: the geometry, its passes and the samples of its half
  class band_t;
    int index;
    int half;
    int p16;
    int q;
    int columns;
    int x_first16;
    longint origin;
    longint row_a;
    longint col_a;
    int t0;
    int samples;
    int first_row;
    int rows;
    int amin16;
    int slope;
    int apod[APOD_ENTRIES];
    longint klo;
    longint klo_c;
    bit stray;
    bit fill_random;
    int lane0_columns[$];
    shortint data[CHANNELS][HALF_SAMPLES];
  endclass

  // One row as sent, with the sums it must give
  typedef struct {
    bit first;
    bit last;
    longint sum0;
    longint sum1;
    int taken;
  } row_t;

  // One row's bus fields, waiting to be presented
  typedef struct {
    logic [POS_W-1:0] base0;
    logic [POS_W-1:0] base1;
    logic [GENERATORS*RX_W-1:0] rx;
    logic [GENERATORS*WEIGHT_W-1:0] weight;
    logic half;
    logic half_last;
    logic lane1;
    row_t entry;
  } bus_t;

  // One fill word, waiting to be written
  typedef struct {
    logic [`ILL_PWB_CHANNEL_W-1:0] channel;
    logic [`ILL_PWB_WORD_IDX_W-1:0] word;
    logic [WORD_W-1:0] data;
  } fill_t;

  // Scoreboard state
  fill_t fill_words[$];
  logic fill_half = 1'b0;
  bus_t row_queue[$];
  bit presenting = 1'b0;
  row_t expected[$];
  row_t going[$];
  band_t fill_queue[$];
  band_t half_band[2];
  bit half_busy[2];
  bit fill_complete[2];
  bit flush_halves = 1'b0;
  int passed = 0;
  int failed = 0;
  int reported = 0;
  int cycle = 0;
  int last_progress = 0;
  int band_count = 0;
  int rows_sent = 0;
  int sums_received = 0;
  int releases = 0;
  int ready_percent = 100;
  int gap_percent = 0;
  int fill_gap_percent = 0;
  bit aborting = 1'b0;
  bit waited = 1'b0;
  bit stray_phase = 1'b0;
  int job_samples = 1024;
  longint pass_klos[$];
  bit pass_halves[$];
  bit measuring = 1'b0;
  string phase_name = "reset";

  // Pass start and latency figures
  int last_end_cycle = -1;
  int start_count = 0;
  int start_total = 0;
  int start_worst = 0;
  int latency_best = 1 << 30;
  int busy_cycles = 0;
  int start_cycles = 0;
  int stall_cycles = 0;

  // Coverage counts
  int seen_outside = 0;
  int seen_entering = 0;
  int seen_lane1_off = 0;
  int seen_single_row = 0;
  int seen_stray = 0;
  int seen_fill_wait = 0;
  int seen_inside = 0;
  int seen_last_sample = 0;
  int seen_before_first = 0;
  int seen_crossing = 0;
  int mid_pass_seeks = 0;
  int seen_below_zero = 0;
  int seen_above_unclipped = 0;
  int seen_past_end = 0;
  int seen_past_half = 0;
  int seen_longer_bands = 0;
  int seen_random_fills = 0;
  int seen_empty_fills = 0;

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

  // Geometry of the specification
  function automatic longint rounded_tx(band_t band, longint row, longint column);
    longint tx;
    tx = band.origin * 256 + row * band.row_a + column * band.col_a;
    return (tx + 32768) >>> 16;
  endfunction

  function automatic longint column_x16(band_t band, int column);
    return longint'(band.x_first16) + longint'(column) * band.p16 / band.q;
  endfunction

  function automatic longint receive(longint row, longint offset);
    longint radicand;
    longint root;
    radicand = 16 * (64 * row * row + offset * offset);
    root = longint'($sqrt(real'(radicand)));
    while (root * root > radicand) root--;
    while ((root + 1) * (root + 1) <= radicand) root++;
    if (radicand > root * root + root) root++;
    return root;
  endfunction

  function automatic longint aperture(band_t band, longint row);
    longint grown;
    grown = (row * band.slope) >>> 10;
    return (grown > band.amin16) ? grown : band.amin16;
  endfunction

  function automatic int weight(band_t band, longint row, longint offset);
    longint distance;
    longint half_width;
    distance   = (offset < 0) ? -offset : offset;
    half_width = aperture(band, row);
    if (distance >= half_width) return 0;
    return band.apod[(32*distance)/half_width];
  endfunction

  // Last sample the band's in-aperture taps read, by the planner's fit test
  function automatic longint highest(band_t band, longint last_row);
    longint span;
    longint reach;
    longint top;
    span = column_x16(band, band.columns - 1);
    if (127 * band.p16 - column_x16(band, 0) > span) span = 127 * band.p16 - column_x16(band, 0);
    reach = aperture(band, last_row) - 1;
    if (span < reach) reach = span;
    top = rounded_tx(band, last_row, 0);
    if (rounded_tx(band, last_row, band.columns - 1) > top) begin
      top = rounded_tx(band, last_row, band.columns - 1);
    end
    return ((top + receive(last_row, reach) - band.t0) >>> 6) + 1;
  endfunction

  // Last recorded sample the band's in-aperture taps read
  function automatic longint highest_recorded(band_t band, longint last_row);
    longint top;
    top = highest(band, last_row);
    return (top < band.samples - 1) ? top : band.samples - 1;
  endfunction

  // Draw a band's geometry and first sample, for the rows of the half to fit
  function automatic void draw_geometry(band_t band, place_t place);
    longint low;
    longint middle;
    int target_k;
    band.q = $urandom_range(1, 2);
    band.p16 = $urandom_range(16, 64);
    if (band.q == 2) band.p16 = band.p16 & ~1;
    band.columns = $urandom_range(1, 9);
    band.x_first16 = $urandom_range(0, 127 * band.p16 - (band.columns - 1) * band.p16 / band.q);
    band.row_a = $urandom_range(0, 32 << 16);
    band.col_a = longint'($urandom_range(0, 2 * ((band.p16 << 18) / band.q))) -
        (band.p16 << 18) / band.q;
    band.origin = $urandom_range(0, 64 * 127 * 4 * 256);
    band.first_row = $urandom_range(0, 2500);
    band.amin16 = $urandom_range(1, 64) * band.p16 / 4 + 1;
    band.slope = 65536 / $urandom_range(8, 64);
    for (int entry = 0; entry < APOD_ENTRIES; entry++) begin
      band.apod[entry] = ($urandom_range(0, 9) == 0) ? 0 : $urandom_range(1, 255);
    end

    // Put the centre channel near a chosen sample
    middle = rounded_tx(band, band.first_row, 0) + receive(band.first_row, 0);
    case (place)
      ANYWHERE: target_k = $urandom_range(0, band.samples - 1);
      EDGES: begin
        if ($urandom_range(0, 1) == 0) target_k = int'($urandom_range(0, 40)) - 20;
        else target_k = band.samples + int'($urandom_range(0, 40)) - 30;
      end
      BELOW_ZERO: target_k = -int'($urandom_range(1, 200));
      default: target_k = band.samples - int'($urandom_range(1, 400));
    endcase
    band.t0 = int'(middle - 64 * longint'(target_k));
    if (band.t0 < 0) band.t0 = 0;
    if (band.t0 > (1 << 20) - 1) band.t0 = (1 << 20) - 1;

    // Start the half at the first sample, or at sample 0 above a negative one
    low = rounded_tx(band, band.first_row, 0);
    if (rounded_tx(band, band.first_row, band.columns - 1) < low) begin
      low = rounded_tx(band, band.first_row, band.columns - 1);
    end
    band.klo   = 16 * ((low + 32 * band.first_row - band.t0) >>> 10);
    band.klo_c = (band.klo > 0) ? band.klo : 0;
  endfunction

  // Draw a band: geometry, first sample, rows that fit the half, samples
  function automatic band_t make_band(int half, int max_rows, place_t place, bit stray);
    band_t band;
    int unclipped_rows;
    int attempts;
    band = new();
    band.index = band_count++;
    band.half = half;
    band.stray = stray;
    band.samples = job_samples;

    // Draw until a row fits, and for the two edge cases until the fit test
    // takes more rows than a test against klo and the unclipped khi would.
    // Those bands read recorded samples that only a half from klo_c holds,
    // or samples past the recording that their half does not hold.
    attempts = 0;
    forever begin
      attempts++;
      draw_geometry(band, place);

      // Take the most rows that still fit the half
      band.rows = 0;
      while (band.rows < max_rows) begin
        longint last;
        last = highest_recorded(band, band.first_row + band.rows);
        if (last - band.klo_c > HALF_SAMPLES - 1) break;
        band.rows++;
      end

      // Count the rows of the test against klo and the unclipped khi
      unclipped_rows = 0;
      while (unclipped_rows < band.rows) begin
        if (highest(band, band.first_row + unclipped_rows) - band.klo > HALF_SAMPLES - 1) break;
        unclipped_rows++;
      end

      if (band.rows != 0 && ((place != BELOW_ZERO && place != PAST_END) ||
                             band.rows > unclipped_rows)) begin
        break;
      end
      if (attempts == DRAW_ATTEMPTS) begin
        fail($sformatf("band %0d: no band of its case in %0d draws", band.index, attempts));
        break;
      end
    end
    if (band.rows == 1) seen_single_row++;
    if (band.klo < 0) seen_below_zero++;
    if (band.rows > unclipped_rows) seen_longer_bands++;

    // Pair the columns into passes
    for (int column = 0; column < band.columns; column++) begin
      if ((column / band.q) % 2 == 0) band.lane0_columns.push_back(column);
    end

    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int offset = 0; offset < HALF_SAMPLES; offset++) begin
        band.data[channel][offset] = shortint'($urandom);
      end
    end
    band.fill_random = ($urandom_range(0, 1) == 0);
    if (band.fill_random) seen_random_fills++;
    return band;
  endfunction

  // Sample k of a channel as a tap reads it
  function automatic longint read_sample(band_t band, int channel, longint k);
    if (k > band.samples - 1) seen_past_end++;
    if (k > band.samples - 1 && k > band.klo_c + HALF_SAMPLES - 1) seen_past_half++;
    if (k < 0 || k > band.samples - 1) return 0;
    if (k < band.klo_c || k > band.klo_c + HALF_SAMPLES - 1) begin
      fail($sformatf(
           "band %0d: an in-aperture tap of channel %0d reads sample %0d outside %0d..%0d",
           band.index,
           channel,
           k,
           band.klo_c,
           band.klo_c + HALF_SAMPLES - 1
           ));
      return 0;
    end
    if (band.klo < 0 && k > band.klo + HALF_SAMPLES - 1) seen_above_unclipped++;
    return band.data[channel][k-band.klo_c];
  endfunction

  // One tap by the specification's difference form
  function automatic longint tap(band_t band, int channel, longint position, int tap_weight);
    longint k;
    longint frac;
    longint first;
    longint second;
    longint interpolated;
    if (tap_weight == 0) return 0;
    k = position >>> 6;
    frac = position & 63;
    seen_inside++;
    if (k == band.samples - 1 && frac != 0) seen_last_sample++;
    if (k == -1 && frac != 0) seen_before_first++;
    if ((k & 15) == 15) seen_crossing++;
    first  = read_sample(band, channel, k);
    second = read_sample(band, channel, k + 1);
    if (k < 0 || k + 1 > band.samples - 1) seen_outside++;
    interpolated = first + ((((second - first) * frac) + 32) >>> 6);
    return tap_weight * interpolated;
  endfunction

  // Drive the fill port with each band's samples once its half is free
  task automatic fill_bands();
    while (fill_queue.size() != 0 && !aborting) begin
      band_t band;
      band = fill_queue[0];
      while (half_busy[band.half] && !aborting) @(posedge aclk);
      if (aborting) break;
      void'(fill_queue.pop_front());
      half_busy[band.half] = 1'b1;
      half_band[band.half] = band;
      fill_half = band.half[0];

      // Write the recorded samples, with zeros past the last one and the
      // other words left old as the specification's fill does, or write
      // every word with random samples past the last one. The taps must
      // read zero there whatever the half holds.
      for (int channel = 0; channel < CHANNELS; channel++) begin
        for (int word = 0; word < CHAN_WORDS; word++) begin
          fill_t fill;
          int first_k;
          int offset;
          first_k = int'(band.klo_c) +
              ((word - int'(band.klo_c >>> 4)) & (CHAN_WORDS - 1)) * WORD_SAMPLES;
          if (first_k > band.samples - 1 && !band.fill_random) continue;
          for (int position = 0; position < WORD_SAMPLES; position++) begin
            offset = first_k + position - int'(band.klo_c);
            if (first_k + position > band.samples - 1 && !band.fill_random) begin
              fill.data[16*position+:16] = '0;
            end else begin
              fill.data[16*position+:16] = band.data[channel][offset];
            end
          end
          fill.channel = channel[`ILL_PWB_CHANNEL_W-1:0];
          fill.word = word[`ILL_PWB_WORD_IDX_W-1:0];
          fill_words.push_back(fill);
        end
      end
      if (fill_words.size() == 0) seen_empty_fills++;
      while (fill_words.size() != 0 && !aborting) @(posedge aclk);
      if (!aborting) begin
        fill_complete[band.half] = 1'b1;
        $display("[%0s] band %0d filled into half %0d at cycle %0d: %0s fill from sample %0d",
                 phase_name, band.index, band.half, cycle, band.fill_random ? "random" : "zero",
                 band.klo_c);
        $display("[%0s] band %0d: klo %0d, %0d rows", phase_name, band.index, band.klo, band.rows);
      end
    end
  endtask

  // Write the queued fill words, one a cycle with gaps now and then
  always @(posedge aclk) begin
    chw_valid <= 1'b0;
    if (aresetn && !aborting && fill_words.size() != 0 && $urandom_range(
            0, 99
        ) >= fill_gap_percent) begin
      fill_t fill;
      fill = fill_words.pop_front();
      chw_valid <= 1'b1;
      chw_half <= fill_half;
      chw_channel <= fill.channel;
      chw_word <= fill.word;
      chw_data <= fill.data;
    end
  end

  // Send every row of a band, pass by pass
  task automatic send_band(band_t band);
    int passes;
    passes = band.lane0_columns.size();
    for (int pass = 0; pass < passes && !aborting; pass++) begin
      int column;
      bit lane1;
      column = band.lane0_columns[pass];
      lane1  = (column + band.q <= band.columns - 1);
      if (!lane1) seen_lane1_off++;

      // Tell the checker the pass's first sample
      pass_klos.push_back(band.klo_c);
      pass_halves.push_back(band.half[0]);

      for (int step = 0; step < band.rows; step++) begin
        longint row;
        longint x16;
        longint base0;
        longint base1;
        bus_t   bus;
        row = band.first_row + step;
        x16 = column_x16(band, column);
        base0 = rounded_tx(band, row, column) - band.t0;
        base1 = lane1 ? rounded_tx(band, row, column + band.q) - band.t0 : longint'($urandom) >>> 6;
        bus.entry.first = (step == 0);
        bus.entry.last = (step == band.rows - 1);
        bus.entry.sum0 = 0;
        bus.entry.sum1 = 0;
        for (int slot = 0; slot < GENERATORS; slot++) begin
          longint offset;
          longint rx;
          int slot_weight;
          offset = x16 - longint'(slot - 1) * band.p16;
          rx = receive(row, offset);
          slot_weight = weight(band, row, offset);
          if (band.stray && slot_weight == 0 && $urandom_range(0, 3) == 0) begin
            rx = $urandom_range(0, (1 << RX_W) - 1);
            seen_stray++;
          end
          if (slot_weight != 0 && step != 0 && weight(band, row - 1, offset) == 0) seen_entering++;
          bus.rx[slot*RX_W+:RX_W] = rx[RX_W-1:0];
          bus.weight[slot*WEIGHT_W+:WEIGHT_W] = slot_weight[WEIGHT_W-1:0];
          if (slot >= 1) begin
            bus.entry.sum0 += tap(band, slot - 1, base0 + rx, slot_weight);
          end
          if (slot <= CHANNELS - 1 && lane1) begin
            bus.entry.sum1 += tap(band, slot, base1 + rx, slot_weight);
          end
        end
        bus.base0 = base0[POS_W-1:0];
        bus.base1 = base1[POS_W-1:0];
        bus.half = band.half[0];
        bus.half_last = (pass == passes - 1);
        bus.lane1 = lane1;
        row_queue.push_back(bus);
      end
    end

    // Wait until the rows are taken
    while (row_queue.size() != 0 && !aborting) @(posedge aclk);
  endtask

  // Present queued rows, held back now and then, and note each one taken. A
  // row on the bus stays there until taken or flushed.
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      s_row_valid <= 1'b0;
      presenting = 1'b0;
    end else begin
      if (presenting && s_row_ready) begin
        row_t entry;
        entry = row_queue.pop_front().entry;
        entry.taken = cycle;
        expected.push_back(entry);
        going.push_back(entry);
        rows_sent++;
        presenting = 1'b0;
      end
      if (!presenting && row_queue.size() != 0 && (measuring || $urandom_range(
              0, 99
          ) >= gap_percent)) begin
        s_row_base0 <= row_queue[0].base0;
        s_row_base1 <= row_queue[0].base1;
        s_row_rx <= row_queue[0].rx;
        s_row_weight <= row_queue[0].weight;
        s_row_first <= row_queue[0].entry.first;
        s_row_last <= row_queue[0].entry.last;
        s_row_half <= row_queue[0].half;
        s_row_half_last <= row_queue[0].half_last;
        s_row_lane1 <= row_queue[0].lane1;
        s_row_valid <= 1'b1;
        presenting = 1'b1;
      end else if (!presenting) begin
        s_row_valid <= 1'b0;
      end
    end
  end

  // Issue the pass descriptors the checker reads
  always @(posedge aclk) begin
    pass_valid <= 1'b0;
    if (pass_klos.size() != 0) begin
      longint klo;
      klo = pass_klos.pop_front();
      pass_data <= '0;
      pass_data[`ILL_PWB_PD_KLO] <= klo[`ILL_PWB_KIDX_W-1:0];
      pass_data[`ILL_PWB_PD_HALF] <= pass_halves.pop_front();
      pass_valid <= 1'b1;
    end
  end

  // Drop sum ready now and then
  always @(posedge aclk) begin
    m_sum_ready <= ($urandom_range(0, 99) < ready_percent);
  end

  // Check each sum against its row
  always @(posedge aclk) begin
    cycle <= cycle + 1;
    if (aresetn && !job_flush && m_sum_valid && m_sum_ready) begin
      row_t entry;
      sums_received++;
      last_progress <= cycle;
      if (expected.size() == 0) begin
        fail("a sum arrived with no row outstanding");
      end else begin
        entry = expected.pop_front();
        if (cycle - entry.taken < latency_best) latency_best = cycle - entry.taken;
        if ($signed(
                m_sum0
            ) != entry.sum0 || $signed(
                m_sum1
            ) != entry.sum1 || m_sum_last != entry.last) begin
          fail($sformatf(
               "row %0d: sums %0d %0d last %0d, expected %0d %0d last %0d",
               sums_received - 1,
               $signed(
                   m_sum0
               ),
               $signed(
                   m_sum1
               ),
               m_sum_last,
               entry.sum0,
               entry.sum1,
               entry.last
               ));
        end else begin
          passed++;
        end
      end
    end
  end

  // Follow rows through the window stage for the pass start cost
  always @(posedge aclk) begin
    if (aresetn && !job_flush) begin
      busy_cycles  <= busy_cycles + int'(count_busy);
      start_cycles <= start_cycles + int'(count_start);
      stall_cycles <= stall_cycles + int'(count_stall);
      if (u_taps.go) begin
        row_t entry;
        entry = going.pop_front();
        if (entry.first && measuring && last_end_cycle >= 0 && !waited) begin
          start_count++;
          start_total += cycle - last_end_cycle - 1;
          if (cycle - last_end_cycle - 1 > start_worst) start_worst = cycle - last_end_cycle - 1;
        end
        if (entry.last) begin
          last_end_cycle <= cycle;
          waited = 1'b0;
        end
      end
      if (!u_taps.row_start && (u_taps.seek != '0)) begin
        mid_pass_seeks++;
        if (!stray_phase)
          fail($sformatf("windows %h moved by more than a word within a pass", u_taps.seek));
      end
      if (u_taps.analysis_valid_reg && !half_filled[u_taps.analysis_half_reg]) begin
        seen_fill_wait++;
        waited = 1'b1;
      end
    end
  end

  // Mark a half filled when its fill completes, and free it at its release
  always @(posedge aclk) begin
    for (int half = 0; half < 2; half++) begin
      if (flush_halves) begin
        half_filled[half] <= 1'b0;
        fill_complete[half] = 1'b0;
      end else if (aresetn && !job_flush && half_release[half]) begin
        releases++;
        if (!half_busy[half]) fail($sformatf("release of half %0d, which holds no band", half));
        half_filled[half] <= 1'b0;
        half_busy[half] = 1'b0;
      end else if (fill_complete[half]) begin
        half_filled[half] <= 1'b1;
        fill_complete[half] = 1'b0;
      end
    end
  end

  // Stop a hung run
  always @(posedge aclk) begin
    if (aresetn && (cycle - last_progress > WATCHDOG_CYCLES)) begin
      fail($sformatf("watchdog at cycle %0d: %0d sums outstanding", cycle, expected.size()));
      finish_run();
    end
  end

  // Run bands of one kind with the given stall rates, then wait for every sum
  task automatic run_phase(string name, int bands, int max_rows, place_t place, bit stray,
                           int ready, int gaps, int fill_gaps, int samples);
    band_t list[$];
    int phase_start;
    int phase_sums;
    int phase_busy;
    int phase_starts;
    int phase_stalls;
    phase_name = name;
    ready_percent = ready;
    gap_percent = gaps;
    fill_gap_percent = fill_gaps;
    measuring = (ready == 100 && gaps == 0);
    stray_phase = stray;
    job_samples = samples;
    cfg[`ILL_PWB_CFG_SAMPLES] <= samples[`ILL_PWB_SAMPLES_W-1:0];
    @(posedge aclk);
    last_end_cycle = -1;
    phase_start = cycle;
    phase_sums = sums_received;
    phase_busy = busy_cycles;
    phase_starts = start_cycles;
    phase_stalls = stall_cycles;
    $display("[%0s] start at cycle %0d: %0d bands, up to %0d rows, %0d samples", name, cycle,
             bands, max_rows, samples);
    for (int band = 0; band < bands; band++) begin
      list.push_back(make_band(band_count % 2, max_rows, place, stray));
    end
    foreach (list[index]) fill_queue.push_back(list[index]);
    last_progress = cycle;
    fork
      fill_bands();
      begin
        foreach (list[index]) begin
          send_band(list[index]);
          $display("[%0s] band %0d sent at cycle %0d: %0d passes of %0d rows, lane 1 %0d", name,
                   list[index].index, cycle, list[index].lane0_columns.size(), list[index].rows,
                   list[index].columns > 1);
        end
      end
    join
    while (expected.size() != 0) @(posedge aclk);
    while (half_busy[0] || half_busy[1]) @(posedge aclk);
    repeat (QUIET_CYCLES) @(posedge aclk);
    $display("[%0s] done at cycle %0d: %0d sums in %0d cycles, busy %0d, start %0d, stall %0d",
             name, cycle, sums_received - phase_sums, cycle - phase_start,
             busy_cycles - phase_busy, start_cycles - phase_starts, stall_cycles - phase_stalls);
    $display("[%0s] %0d passed, %0d failed", name, passed, failed);
  endtask

  // Flush in the middle of a band and check that nothing of it comes out
  task automatic run_flush();
    band_t band;
    int wait_cycles;
    phase_name = "flush";
    ready_percent = 70;
    gap_percent = 10;
    fill_gap_percent = 0;
    measuring = 1'b0;
    $display("[flush] start at cycle %0d", cycle);
    band = make_band(band_count % 2, 60, ANYWHERE, 1'b0);
    fill_queue.push_back(band);
    wait_cycles = CHANNELS * CHAN_WORDS + $urandom_range(20, 200);
    fork
      fill_bands();
      send_band(band);
      begin
        repeat (wait_cycles) @(posedge aclk);
        aborting = 1'b1;
      end
    join
    job_flush <= 1'b1;
    row_queue.delete();
    fill_words.delete();
    @(posedge aclk);
    job_flush <= 1'b0;
    flush_halves = 1'b1;
    @(posedge aclk);
    flush_halves = 1'b0;
    half_busy[0] = 1'b0;
    half_busy[1] = 1'b0;
    fill_queue.delete();
    pass_klos.delete();
    pass_halves.delete();
    $display("[flush] flushed at cycle %0d with %0d sums outstanding", cycle, expected.size());
    expected.delete();
    going.delete();
    aborting = 1'b0;
    repeat (QUIET_CYCLES) @(posedge aclk);
    if (m_sum_valid) fail("a sum came out after the flush");
  endtask

  function automatic void finish_run();
    if (expected.size() != 0) fail($sformatf("%0d sums never arrived", expected.size()));
    if (start_count != 0) begin
      $display("figure: pass start %0.1f cycles on average, %0d at worst, over %0d passes",
               real'(start_total) / start_count, start_worst, start_count);
    end
    $display("figure: row latency %0d cycles from the row taken to its sum taken", latency_best);
    $display("coverage: %0d bands, %0d rows, %0d releases, %0d taps reading outside the samples",
             band_count, rows_sent, releases, seen_outside);
    $display(
        "coverage: %0d taps entering the aperture, %0d passes without lane 1, %0d one-row bands",
        seen_entering, seen_lane1_off, seen_single_row);
    $display("coverage: %0d stray positions, %0d cycles waiting for a fill", seen_stray,
             seen_fill_wait);
    $display(
        "coverage: %0d in-aperture taps, %0d between the last sample and the next, %0d before the first",
        seen_inside, seen_last_sample, seen_before_first);
    $display("coverage: %0d in-aperture taps reading across a word, %0d window jumps within a pass",
             seen_crossing, mid_pass_seeks);
    $display("coverage: %0d bands with klo below 0, %0d taps reading above klo + 511 in them",
             seen_below_zero, seen_above_unclipped);
    $display("coverage: %0d taps reading past the last sample, %0d of them also past the half",
             seen_past_end, seen_past_half);
    $display("coverage: %0d bands longer than a fit test against klo allows", seen_longer_bands);
    $display("coverage: %0d random fills, %0d empty fills", seen_random_fills, seen_empty_fills);
    if (seen_last_sample == 0 || seen_before_first == 0) fail("the recording edges were not read");
    if (seen_above_unclipped == 0) begin
      fail("no tap read a sample that only a half from sample 0 holds");
    end
    if (seen_past_half == 0) fail("no tap read past both the last sample and its half");
    $display("%0d passed, %0d failed", passed, failed);
`ifdef VERILATOR
    if (failed != 0) $fatal(1);
`endif
    $finish;
  endfunction

  initial begin
    cfg = '0;
    repeat (4) @(posedge aclk);
    aresetn <= 1'b1;
    repeat (4) @(posedge aclk);

    // Each phase is one job with its own sample count
    run_phase("throughput", 4, 430, ANYWHERE, 1'b0, 100, 0, 0, $urandom_range(2048, 8192));
    if (start_count == 0) fail("no pass start was measured");
    if (start_worst > START_LIMIT) begin
      fail($sformatf("pass start took %0d cycles, more than %0d", start_worst, START_LIMIT));
    end
    run_phase("stalls", 4, 40, ANYWHERE, 1'b0, 60, 20, 10, $urandom_range(64, 8192));
    run_phase("edges", 8, 30, EDGES, 1'b0, 80, 10, 0, $urandom_range(64, 400));
    run_phase("below zero", 3, 1000, BELOW_ZERO, 1'b0, 80, 10, 0, $urandom_range(1024, 8192));
    run_phase("past end", 3, 1000, PAST_END, 1'b0, 80, 10, 0, $urandom_range(600, 2000));
    run_phase("stray", 3, 40, ANYWHERE, 1'b1, 85, 5, 0, $urandom_range(1024, 8192));
    run_flush();
    run_phase("after flush", 2, 30, ANYWHERE, 1'b0, 90, 5, 0, $urandom_range(64, 8192));
    finish_run();
  end

endmodule
