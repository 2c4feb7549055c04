// Compounder angle order proof harness

`include "ill_pwb_defs.vh"

// Shrink the accumulator to eight words a lane. The compounder takes its depth from these two
// macros only, and this file is read first in one compilation unit.
`undef ILL_PWB_ACC_DEPTH
`define ILL_PWB_ACC_DEPTH 8
`undef ILL_PWB_ACC_ADDR_W
`define ILL_PWB_ACC_ADDR_W 3

module ill_pwb_compound_order_formal #(
    parameter int ROWS_MAX = 32
) (
    input logic aclk,
    input logic aresetn,
    input logic job_flush,
    input logic [`ILL_PWB_CFG_W-1:0] cfg,
    input logic [`ILL_PWB_APOD_W-1:0] cfg_apod,
    input logic [`ILL_PWB_LANE_SUM_W-1:0] s_sum0,
    input logic [`ILL_PWB_LANE_SUM_W-1:0] s_sum1,
    input logic [`ILL_PWB_LANES-1:0] m_pix_ready,

    // Column pairs of every job: P passes, the first lane1_passes of them with lane 1
    input logic [2:0] pass_last,
    input logic [3:0] lane1_passes,

    // Free choices of the sequencer and tap array models
    input logic issue,
    input logic [$clog2(ROWS_MAX+1)-1:0] pick_rows,
    input logic pick_band_last,
    input logic pick_last_angle,
    input logic sum_offer,
    input logic s_sum_last,

    // Word and lane whose accesses are followed
    input logic [`ILL_PWB_ACC_ADDR_W-1:0] watch_word,
    input logic watch_lane
);

  localparam int ADDR_W = `ILL_PWB_ACC_ADDR_W;
  localparam int DEPTH = `ILL_PWB_ACC_DEPTH;
  localparam int ROWS_W = $clog2(ROWS_MAX + 1);
  localparam int PENDING_MAX = 5;
  localparam int FIFO_DEPTH = 4;
  localparam int ENTRY_W = ADDR_W + 3 + `ILL_PWB_LANES * `ILL_PWB_ACC_WORD_W;

  // Words of a pass of the given rows
  function automatic logic [3:0] words(input logic [ROWS_W-1:0] rows);
    return 4'(({2'b00, rows} + 3'd3) >> 2);
  endfunction

  // Passes as the compounder keeps them
  typedef struct packed {
    logic [2:0] index;
    logic [ROWS_W-1:0] rows;
    logic lane1;
    logic first;
    logic last;
    logic sweep_end;
    logic job_last;
  } pass_t;

  logic [3:0] passes;
  logic [3:0] band_words;

  assign passes = 4'(pass_last) + 1'b1;

  // Check one pass's own fields
  function automatic logic pass_fits(input pass_t pass);
    return (pass.index <= pass_last) && (pass.rows != '0) && (pass.rows <= ROWS_W'(ROWS_MAX)) &&
        (8'(passes) * 8'(words(pass.rows)) <= 8'(DEPTH)) && (pass.sweep_end == (pass.index == pass_last)) &&
        (pass.lane1 == ({1'b0, pass.index} < lane1_passes)) &&
        (!pass.job_last || (pass.sweep_end && pass.last));
  endfunction

  // Check that one pass follows another: passes in order within an angle, angles of one band
  // with the same rows, and a new band or job after the band's last angle
  function automatic logic pass_follows(input pass_t older, input pass_t newer);
    if (!older.sweep_end) begin
      return (newer.index == older.index + 1'b1) && (newer.rows == older.rows) &&
          (newer.first == older.first) && (newer.last == older.last);
    end else if (!older.last) begin
      return (newer.index == '0) && (newer.rows == older.rows) && !newer.first;
    end
    return (newer.index == '0) && newer.first;
  endfunction

  // Sequencer model: jobs of bands, bands of angles in order, angles of passes 0 to P - 1. The
  // rows Z are fixed for a band, and every pass meets the accumulator limit P ceil(Z / 4) <= 8.
  logic job_open_reg;
  logic band_last_reg;
  pass_t issued_reg;
  pass_t next;
  logic band_end;

  assign band_end = !job_open_reg || (issued_reg.sweep_end && issued_reg.last);

  always_comb begin
    next.index = (band_end || issued_reg.sweep_end) ? 3'd0 : issued_reg.index + 1'b1;
    next.rows = band_end ? pick_rows : issued_reg.rows;
    next.first = band_end || (!issued_reg.sweep_end && issued_reg.first);
    next.last = (band_end || issued_reg.sweep_end) ? pick_last_angle : issued_reg.last;
    next.sweep_end = (next.index == pass_last);
    next.lane1 = ({1'b0, next.index} < lane1_passes);
    next.job_last = next.sweep_end && next.last && (band_end ? pick_band_last : band_last_reg);
  end

  // Pass register towards the compounder, which holds its pass until taken
  logic cpass_valid_reg;
  pass_t waiting;
  logic [`ILL_PWB_PD_W-1:0] cpass_data;
  logic s_cpass_ready;
  logic pass_issue;

  assign pass_issue = issue && (!cpass_valid_reg || s_cpass_ready);

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      job_open_reg <= 1'b0;
      cpass_valid_reg <= 1'b0;
    end else if (pass_issue) begin
      job_open_reg <= !next.job_last;
      cpass_valid_reg <= 1'b1;
    end else if (s_cpass_ready) begin
      cpass_valid_reg <= 1'b0;
    end
  end

  always_ff @(posedge aclk) begin
    if (pass_issue) begin
      issued_reg <= next;
      if (band_end) begin
        band_last_reg <= pick_band_last;
      end
      waiting <= next;
    end
  end

  always_comb begin
    cpass_data = '0;
    cpass_data[`ILL_PWB_PD_PASS] = `ILL_PWB_PASS_W'(waiting.index);
    cpass_data[`ILL_PWB_PD_ROWS] = `ILL_PWB_ROWS_W'(waiting.rows);
    cpass_data[`ILL_PWB_PD_LANE1] = waiting.lane1;
    cpass_data[`ILL_PWB_PD_FIRST_ANGLE] = waiting.first;
    cpass_data[`ILL_PWB_PD_LAST_ANGLE] = waiting.last;
    cpass_data[`ILL_PWB_PD_HALF_LAST] = waiting.sweep_end;
    cpass_data[`ILL_PWB_PD_JOB_LAST] = waiting.job_last;
  end

  // Lane sums arrive at any time and end a pass at any row. The words retire in the order they
  // were issued whatever the rows, so the order rules hold for every row stream.
  logic s_sum_ready;
  logic sum_held;
  logic sum_held_last;

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      sum_held <= 1'b0;
    end else begin
      sum_held <= sum_offer && !s_sum_ready;
      sum_held_last <= s_sum_last;
    end
  end

  // Compounder
  logic [`ILL_PWB_LANES-1:0] m_pix_valid;
  logic [`ILL_PWB_LANES*`ILL_PWB_OUT_W-1:0] m_pix_data;
  logic [`ILL_PWB_SATURATED_W-1:0] saturated;

  ill_pwb_compound u_compound (
      .aclk(aclk),
      .aresetn(aresetn),
      .cfg(cfg),
      .cfg_apod(cfg_apod),
      .job_flush(job_flush),
      .s_cpass_valid(cpass_valid_reg),
      .s_cpass_ready(s_cpass_ready),
      .s_cpass_data(cpass_data),
      .s_sum_valid(sum_offer),
      .s_sum_ready(s_sum_ready),
      .s_sum0(s_sum0),
      .s_sum1(s_sum1),
      .s_sum_last(s_sum_last),
      .m_pix_valid(m_pix_valid),
      .m_pix_ready(m_pix_ready),
      .m_pix_data(m_pix_data),
      .saturated(saturated)
  );

  // Start in reset, and hold the job shape and the watched word
  logic started = 1'b0;
  logic [2:0] pass_last_reg;
  logic [3:0] lane1_passes_reg;
  logic [ADDR_W-1:0] watch_word_reg;
  logic watch_lane_reg;

  always_ff @(posedge aclk) begin
    started <= 1'b1;
    pass_last_reg <= pass_last;
    lane1_passes_reg <= lane1_passes;
    watch_word_reg <= watch_word;
    watch_lane_reg <= watch_lane;
  end

  always_comb begin
    if (!started) begin
      assume (!aresetn);
    end else begin
      assume ((pass_last == pass_last_reg) && (lane1_passes == lane1_passes_reg));
      assume ((watch_word == watch_word_reg) && (watch_lane == watch_lane_reg));
    end
    assume (lane1_passes <= passes);
    assume ((pick_rows != '0) && (pick_rows <= ROWS_W'(ROWS_MAX)));
    assume (8'(passes) * 8'(words(pick_rows)) <= 8'(DEPTH));
    if (aresetn && sum_held) begin
      assume (sum_offer && (s_sum_last == sum_held_last));
    end
  end

  // Accesses of the watched word
  logic watch_hit;
  logic watch_read;
  logic watch_write;
  logic awaiting_read_reg;
  logic [1:0] reads_reg;
  logic write_last_reg;

  assign watch_hit = u_compound.acc_ce[watch_lane] && (u_compound.acc_addr == watch_word);
  assign watch_read = watch_hit && !u_compound.acc_we;
  assign watch_write = watch_hit && u_compound.acc_we;

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      awaiting_read_reg <= 1'b0;
      reads_reg <= '0;
      write_last_reg <= 1'b0;
    end else begin
      if (watch_write) begin
        awaiting_read_reg <= 1'b1;
      end else if (watch_read) begin
        awaiting_read_reg <= 1'b0;
      end
      if (watch_read && (reads_reg != 2'd3)) begin
        reads_reg <= reads_reg + 1'b1;
      end
      write_last_reg <= watch_write;
    end
  end

  // Properties, checked out of reset
  always_comb begin
    if (started && aresetn) begin
      read_after_write_landed : assert (!watch_read || awaiting_read_reg);
      write_after_read : assert (!watch_write || !awaiting_read_reg);
    end
  end

  // Reachability of the cases the proof is about
  always_comb begin
    if (started && aresetn) begin
      read_waits_on_write : cover (u_compound.pass_valid_reg && !u_compound.pass_first_reg && u_compound.word_hazard && (u_compound.word_addr_reg == watch_word));
      read_after_write_next_cycle : cover (watch_read && write_last_reg);
      third_angle_read : cover (watch_read && (reads_reg == 2'd1));
    end
  end

  // Invariants that make the proof inductive. They follow the passes from the sequencer model to
  // the compounder's current pass, and the words from their issue to their retirement.

  // Passes on their way: the compounder's current pass, the two of its pass slice and the one
  // in the register, oldest first
  logic current_valid_reg;
  pass_t current_reg;
  logic [3:0] current_words_reg;
  pass_t slice_head;
  pass_t slice_skid;
  logic load;

  // Take the pass fields as the compounder keeps them
  function automatic pass_t from_slice(input logic [23:0] fields);
    pass_t pass;
    pass.index = fields[2:0];
    pass.rows = fields[7+:ROWS_W];
    pass.lane1 = fields[20];
    pass.first = fields[21];
    pass.last = fields[22];
    pass.sweep_end = fields[23];
    pass.job_last = 1'b0;
    return pass;
  endfunction

  assign load = u_compound.next_pass_valid && u_compound.next_pass_take;
  assign slice_head = from_slice(u_compound.u_pass_slice.m_data_reg);
  assign slice_skid = from_slice(u_compound.u_pass_slice.skid_data_reg);

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      current_valid_reg <= 1'b0;
    end else if (load) begin
      current_valid_reg <= 1'b1;
    end
    if (load) begin
      current_reg <= from_slice(u_compound.next_pass);
      current_words_reg <= '0;
    end else if (u_compound.issue) begin
      current_words_reg <= current_words_reg + 1'b1;
    end
  end

  // Words issued and not retired, oldest first, as the compounder's stages hold them
  logic [ADDR_W-1:0] held_addr[PENDING_MAX];
  logic held_write[PENDING_MAX];
  logic held_lane1[PENDING_MAX];
  logic [2:0] held_count;
  logic held_c;
  logic [2:0] fifo_count;
  logic [1:0] fifo_read;

  assign held_c = u_compound.c_valid_reg && u_compound.c_word_end_reg;
  assign fifo_count = 3'(u_compound.u_entries.count_reg);
  assign fifo_read = u_compound.u_entries.g_flops.read_ptr_reg;

  always_comb begin
    logic [ENTRY_W-1:0] entry;
    held_count = '0;
    for (int slot = 0; slot < PENDING_MAX; slot++) begin
      held_addr[slot] = '0;
      held_write[slot] = 1'b0;
      held_lane1[slot] = 1'b0;
    end
    if (held_c) begin
      held_addr[0] = u_compound.c_addr_reg;
      held_write[0] = u_compound.c_write_reg;
      held_lane1[0] = u_compound.c_lane1_reg;
      held_count = 3'd1;
    end
    for (int slot = 0; slot < FIFO_DEPTH; slot++) begin
      if (3'(slot) < fifo_count) begin
        entry = u_compound.u_entries.g_flops.mem_reg[2'(fifo_read+2'(slot))];
        held_addr[held_count] = entry[ADDR_W-1:0];
        held_write[held_count] = !entry[ADDR_W+1];
        held_lane1[held_count] = entry[ADDR_W+2];
        held_count = held_count + 1'b1;
      end
    end
    if (u_compound.inflight_valid_reg) begin
      held_addr[held_count] = u_compound.inflight_addr_reg;
      held_write[held_count] = !u_compound.inflight_last_reg;
      held_lane1[held_count] = u_compound.inflight_lane1_reg;
      held_count = held_count + 1'b1;
    end
  end

  // Position of the next issue in its angle's sweep, and the band's words a sweep
  logic [3:0] sweep_at;
  logic sweep_closed;
  logic [3:0] sweep_words;
  logic [3:0] lane1_words;

  assign sweep_at = 4'(8'(current_reg.index) * 8'(words(current_reg.rows)) + 8'(current_words_reg));
  assign band_words = 4'(8'(passes) * 8'(words(current_reg.rows)));
  assign lane1_words = 4'(8'(lane1_passes) * 8'(words(current_reg.rows)));
  assign sweep_closed = current_reg.sweep_end && (current_words_reg == words(current_reg.rows));
  assign sweep_words = 4'(u_compound.sweep_words_reg);

  // Watched word among the held words
  logic watch_held;
  logic watch_held_write;
  logic watch_in_band;

  assign watch_in_band = ({1'b0, watch_word} < band_words) &&
      (!watch_lane || ({1'b0, watch_word} < lane1_words));

  always_comb begin
    watch_held = 1'b0;
    watch_held_write = 1'b0;
    for (int slot = 0; slot < PENDING_MAX; slot++) begin
      if ((3'(slot) < held_count) && (held_addr[slot] == watch_word) &&
          (!watch_lane || held_lane1[slot])) begin
        watch_held = 1'b1;
        watch_held_write = watch_held_write || held_write[slot];
      end
    end
  end

  always_comb begin
    if (started && aresetn) begin
      // The pass chain, from the current pass to the model's last issued one
      chain_slice : assert (!u_compound.u_pass_slice.skid_valid_reg || u_compound.u_pass_slice.m_valid_reg);
      chain_head_clean : assert (!u_compound.u_pass_slice.m_valid_reg || ((u_compound.u_pass_slice.m_data_reg[6:3] == '0) && (u_compound.u_pass_slice.m_data_reg[19:7+ROWS_W] == '0)));
      chain_skid_clean : assert (!u_compound.u_pass_slice.skid_valid_reg || ((u_compound.u_pass_slice.skid_data_reg[6:3] == '0) && (u_compound.u_pass_slice.skid_data_reg[19:7+ROWS_W] == '0)));
      chain_current : assert (!current_valid_reg || pass_fits(current_reg));
      chain_head_fits : assert (!u_compound.u_pass_slice.m_valid_reg || pass_fits(slice_head));
      chain_skid_fits : assert (!u_compound.u_pass_slice.skid_valid_reg || pass_fits(slice_skid));
      chain_waiting_fits : assert (!cpass_valid_reg || pass_fits(waiting));
      chain_head : assert (!u_compound.u_pass_slice.m_valid_reg || (current_valid_reg ? pass_follows(current_reg, slice_head) : (slice_head.first && (slice_head.index == '0))));
      chain_skid : assert (!u_compound.u_pass_slice.skid_valid_reg || pass_follows(slice_head, slice_skid));
      chain_waiting : assert (!cpass_valid_reg || (u_compound.u_pass_slice.skid_valid_reg ? pass_follows(slice_skid, waiting) : u_compound.u_pass_slice.m_valid_reg ? pass_follows(slice_head, waiting) : current_valid_reg ? pass_follows(current_reg, waiting) : (waiting.first && (waiting.index == '0))));
      chain_model : assert (cpass_valid_reg ? ((issued_reg == waiting) && job_open_reg == !waiting.job_last) : u_compound.u_pass_slice.skid_valid_reg ? ((issued_reg[$bits(pass_t)-1:1] == slice_skid[$bits(pass_t)-1:1]) && (job_open_reg || (slice_skid.sweep_end && slice_skid.last))) : u_compound.u_pass_slice.m_valid_reg ? ((issued_reg[$bits(pass_t)-1:1] == slice_head[$bits(pass_t)-1:1]) && (job_open_reg || (slice_head.sweep_end && slice_head.last))) : current_valid_reg ? ((issued_reg[$bits(pass_t)-1:1] == current_reg[$bits(pass_t)-1:1]) && (job_open_reg || (current_reg.sweep_end && current_reg.last))) : !job_open_reg);

      // The current pass in the compounder
      pass_idle : assert (current_valid_reg || (!u_compound.pass_valid_reg && (u_compound.word_addr_reg == '0) && (u_compound.pending_reg == '0)));
      pass_words : assert (!current_valid_reg || ((u_compound.pass_valid_reg == (current_words_reg < words(current_reg.rows))) && (current_words_reg <= words(current_reg.rows))));
      pass_rows : assert (!u_compound.pass_valid_reg || (u_compound.rows_left_reg == `ILL_PWB_ROWS_W'(current_reg.rows) - `ILL_PWB_ROWS_W'(4 * current_words_reg)));
      pass_address : assert (!current_valid_reg || (u_compound.word_addr_reg == ADDR_W'(sweep_at)));
      pass_flags : assert (!current_valid_reg || ((u_compound.pass_first_reg == current_reg.first) && (u_compound.pass_last_reg == current_reg.last) && (u_compound.pass_sweep_end_reg == current_reg.sweep_end) && (u_compound.pass_lane1_reg == current_reg.lane1)));
      sweep_length : assert (!current_valid_reg || !(!current_reg.first || sweep_closed) || (sweep_words == band_words));

      // Held words: counted, in issue order, each from its sweep
      held_pending : assert ((held_count == 3'(u_compound.pending_reg)) && (held_count <= 3'(PENDING_MAX)));
      held_fifo : assert ((fifo_count <= 3'(FIFO_DEPTH)) && (u_compound.u_entries.g_flops.write_ptr_reg == 2'(fifo_read + 2'(fifo_count))));
      held_window : assert (!(current_valid_reg && !current_reg.first && (sweep_at != '0)) || ({1'b0, held_count} <= sweep_words));
      held_stage : assert (!u_compound.c_valid_reg || (u_compound.c_output_reg == !u_compound.c_write_reg));

      // The watched word: written and waiting for the next angle, or owed a write, or not read
      // by the next access
      watch_idle : assert (current_valid_reg || (!awaiting_read_reg && !watch_held));
      watch_written : assert (!(current_valid_reg && awaiting_read_reg) || (!watch_held && watch_in_band && ((!current_reg.last && (sweep_at > 4'(watch_word))) || (!current_reg.first && (sweep_at <= 4'(watch_word))))));
      watch_owed : assert (!(current_valid_reg && !awaiting_read_reg) || watch_held_write || !watch_in_band || (current_reg.first && (sweep_at <= 4'(watch_word))) || (current_reg.last && (sweep_at > 4'(watch_word))));
    end
  end

  // Each held word sits where its sweep put it. Words of older sweeps are never written, because
  // a sweep's last issue waits for the writes of the sweep before it.
  for (genvar SLOT = 0; SLOT < PENDING_MAX; SLOT++) begin : g_held
    always_comb begin
      if (started && aresetn) begin
        held_this_sweep : assert (!(current_valid_reg && (3'(SLOT) < held_count) && (4'(held_count - 3'(SLOT)) <= sweep_at)) || ((4'(held_addr[SLOT]) == sweep_at - 4'(held_count - 3'(SLOT))) && (held_write[SLOT] == !current_reg.last) && (held_lane1[SLOT] == (4'(held_addr[SLOT]) < lane1_words))));
        held_last_sweep : assert (!(current_valid_reg && !current_reg.first && (3'(SLOT) < held_count) && (4'(held_count - 3'(SLOT)) > sweep_at) && (5'(held_count - 3'(SLOT)) <= 5'(sweep_at) + 5'(sweep_words))) || ((5'(held_addr[SLOT]) == 5'(sweep_at) + 5'(sweep_words) - 5'(held_count - 3'(SLOT))) && held_write[SLOT] && (held_lane1[SLOT] == (4'(held_addr[SLOT]) < lane1_words))));
        held_older : assert (!(current_valid_reg && (3'(SLOT) < held_count) && (5'(held_count - 3'(SLOT)) > 5'(sweep_at) + (current_reg.first ? 5'd0 : 5'(sweep_words)))) || !held_write[SLOT]);
      end
    end
  end

endmodule
