// Correlation array checker

`include "ill_ste_defs.vh"

module ill_ste_corr_checker #(
    parameter int LANES = 16
) (
    input logic aclk,
    input logic aresetn,
    input logic job_flush,
    input logic s_kdesc_valid,
    input logic s_kdesc_ready,
    input logic [`ILL_KD_W-1:0] s_kdesc_data,
    input logic tile_rd_valid,
    input logic tile_rd_advance,
    input logic tile_rd_half,
    input logic [`ILL_SEARCH_ADDR_W-1:0] tile_rd_search_addr,
    input logic [`ILL_REF_ADDR_W-1:0] tile_rd_ref_addr,
    input logic m_group_valid,
    input logic m_group_ready,
    input logic [`ILL_GH_W-1:0] m_group_header,
    input logic [`ILL_KS_W-1:0] m_group_kernel,
    input logic [LANES*`ILL_ACC_W-1:0] m_group_corr,
    input logic [LANES*`ILL_ACC_W-1:0] m_group_energy,
    input logic [`ILL_ACC_W-1:0] m_group_kernel_energy,
    input logic tile_release,
    input logic tile_release_half,
    input logic array_busy,
    input logic beat_group_first,
    input logic group_push,
    input logic group_push_ready
);

  // Beats between the read request and the accumulators, plus the buffer
  localparam int PIPELINE_STAGES = 7;
  localparam int BUFFER_GROUPS = 2;
  localparam int MAX_IN_FLIGHT = PIPELINE_STAGES + BUFFER_GROUPS;
  localparam int MASK_W = `ILL_ARRAY_LANES;

  logic take;
  logic group_start;
  logic group_out;
  int   in_flight_reg;

  assign take = s_kdesc_valid && s_kdesc_ready;
  assign group_start = tile_rd_valid && tile_rd_advance && beat_group_first;
  assign group_out = m_group_valid && m_group_ready;

  // Count groups started and delivered
  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      in_flight_reg <= 0;
    end else begin
      in_flight_reg <= in_flight_reg + int'(group_start) - int'(group_out);
    end
  end

  // Descriptors accepted and not yet finished
  logic [`ILL_KERNEL_IDX_W-1:0] kernel_queue[$];
  logic release_queue[$];
  logic [`ILL_KERNEL_IDX_W-1:0] oldest_kernel;
  logic oldest_valid;
  logic oldest_release_half;
  logic release_owed;

  always_comb begin
    oldest_valid = (kernel_queue.size() != 0);
    oldest_kernel = oldest_valid ? kernel_queue[0] : '0;
    release_owed = (release_queue.size() != 0);
    oldest_release_half = release_owed ? release_queue[0] : 1'b0;
  end

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      kernel_queue.delete();
      release_queue.delete();
    end else begin
      if (group_out && m_group_header[`ILL_GH_LAST] && oldest_valid) begin
        void'(kernel_queue.pop_front());
      end
      if (tile_release && release_owed) begin
        void'(release_queue.pop_front());
      end
      if (take) begin
        kernel_queue.push_back(s_kdesc_data[`ILL_KD_INDEX]);
        if (s_kdesc_data[`ILL_KD_TILE_LAST]) begin
          release_queue.push_back(s_kdesc_data[`ILL_KD_HALF]);
        end
      end
    end
  end

  // Previous group delivered
  logic previous_last_reg;
  logic previous_row_last_reg;
  logic [`ILL_LAG_A_W-1:0] previous_lag_a_reg;
  logic [`ILL_LAG_L_W-1:0] previous_lag_l_reg;
  logic [`ILL_KS_W-1:0] previous_kernel_reg;
  logic [`ILL_ACC_W-1:0] previous_kernel_energy_reg;

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      previous_last_reg <= 1'b1;
    end else if (group_out) begin
      previous_last_reg <= m_group_header[`ILL_GH_LAST];
    end
  end

  always_ff @(posedge aclk) begin
    if (group_out) begin
      previous_row_last_reg <= m_group_header[`ILL_GH_ROW_LAST];
      previous_lag_a_reg <= m_group_header[`ILL_GH_LAG_A];
      previous_lag_l_reg <= m_group_header[`ILL_GH_LAG_L];
      previous_kernel_reg <= m_group_kernel;
      previous_kernel_energy_reg <= m_group_kernel_energy;
    end
  end

  // Expected position of the group in its kernel
  int lag_a;
  int lag_l;
  int a_lo;
  int a_hi;
  int l_lo;
  int l_hi;
  logic empty;
  logic row_last_expected;
  logic last_expected;
  logic [MASK_W-1:0] mask_expected;
  logic position_expected;

  always_comb begin
    lag_a = int'($signed(m_group_header[`ILL_GH_LAG_A]));
    lag_l = int'($signed(m_group_header[`ILL_GH_LAG_L]));
    a_lo = int'($signed(m_group_kernel[`ILL_KS_A_LO]));
    a_hi = int'($signed(m_group_kernel[`ILL_KS_A_HI]));
    l_lo = int'($signed(m_group_kernel[`ILL_KS_L_LO]));
    l_hi = int'($signed(m_group_kernel[`ILL_KS_L_HI]));
    empty = m_group_kernel[`ILL_KS_EMPTY];
    row_last_expected = (lag_a + LANES > a_hi);
    last_expected = row_last_expected && (lag_l == l_hi);
    for (int n = 0; n < MASK_W; n++) begin
      mask_expected[n] = (n < LANES) && !empty && (lag_a + n <= a_hi);
    end
    if (m_group_header[`ILL_GH_FIRST]) begin
      position_expected = (lag_a == a_lo) && (lag_l == l_lo);
    end else if (previous_row_last_reg) begin
      position_expected = (lag_a == a_lo) && (lag_l == int'($signed(previous_lag_l_reg)) + 1);
    end else begin
      position_expected = (lag_a == int'($signed(previous_lag_a_reg)) + LANES) &&
          (lag_l == int'($signed(previous_lag_l_reg)));
    end
  end

  // Handshakes
  ill_handshake_checker #(
      .DATA_W(`ILL_KD_W)
  ) u_kdesc_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .valid(s_kdesc_valid),
      .ready(s_kdesc_ready),
      .data(s_kdesc_data)
  );

  ill_handshake_checker #(
      .DATA_W(`ILL_GH_W + `ILL_KS_W + (2 * LANES + 1) * `ILL_ACC_W)
  ) u_group_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .valid(m_group_valid),
      .ready(m_group_ready),
      .data({m_group_header, m_group_kernel, m_group_corr, m_group_energy, m_group_kernel_energy})
  );

  // The array's stall is the ready of its tile reads
  ill_handshake_checker #(
      .DATA_W(1 + `ILL_SEARCH_ADDR_W + `ILL_REF_ADDR_W)
  ) u_tile_read_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .valid(tile_rd_valid),
      .ready(tile_rd_advance),
      .data({tile_rd_half, tile_rd_search_addr, tile_rd_ref_addr})
  );

  // Groups in equal groups out
  groups_in_flight :
  assert property (@(posedge aclk) disable iff (!aresetn) (in_flight_reg >= 0) && (in_flight_reg <= MAX_IN_FLIGHT))
  else $error("%m: %0d groups in flight", $sampled(in_flight_reg));

  group_from_issue :
  assert property (@(posedge aclk) disable iff (!aresetn) m_group_valid |-> (in_flight_reg > 0))
  else $error("%m: group offered that was never started");

  push_has_room :
  assert property (@(posedge aclk) disable iff (!aresetn) group_push |-> group_push_ready)
  else $error("%m: group ended into a full output buffer");

  flush_empties :
  assert property (@(posedge aclk) disable iff (!aresetn) job_flush |=> (!m_group_valid && !tile_rd_valid))
  else $error("%m: array not idle after flush");

  // Group order within a kernel
  group_of_oldest_kernel :
  assert property (@(posedge aclk) disable iff (!aresetn)
      group_out |-> (oldest_valid && (m_group_kernel[`ILL_KS_INDEX] == oldest_kernel)))
  else
    $error(
        "%m: group of kernel %0d, expected kernel %0d",
        $sampled(
            m_group_kernel[`ILL_KS_INDEX]
        ),
        $sampled(
            oldest_kernel
        )
    );

  first_after_last :
  assert property (@(posedge aclk) disable iff (!aresetn) group_out |-> (m_group_header[`ILL_GH_FIRST] == previous_last_reg))
  else
    $error(
        "%m: first flag %0d after a group with last flag %0d",
        $sampled(
            m_group_header[`ILL_GH_FIRST]
        ),
        $sampled(
            previous_last_reg
        )
    );

  same_kernel :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (group_out && !m_group_header[`ILL_GH_FIRST]) |->
      ((m_group_kernel == previous_kernel_reg) && (m_group_kernel_energy == previous_kernel_energy_reg)))
  else $error("%m: sideband or kernel energy changed within a kernel");

  lag_sequence :
  assert property (@(posedge aclk) disable iff (!aresetn) group_out |-> position_expected)
  else $error("%m: group at lag (%0d, %0d) out of sequence", $sampled(lag_a), $sampled(lag_l));

  row_and_kernel_end :
  assert property (@(posedge aclk) disable iff (!aresetn)
      group_out |-> ((m_group_header[`ILL_GH_ROW_LAST] == row_last_expected) && (m_group_header[`ILL_GH_LAST] == last_expected)))
  else
    $error("%m: row or kernel end flag wrong at lag (%0d, %0d)", $sampled(lag_a), $sampled(lag_l));

  mask_matches_a_hi :
  assert property (@(posedge aclk) disable iff (!aresetn) m_group_valid |-> (m_group_header[`ILL_GH_MASK] == mask_expected))
  else
    $error(
        "%m: mask %h, expected %h", $sampled(m_group_header[`ILL_GH_MASK]), $sampled(mask_expected)
    );

  // Tile release and busy
  release_owed_half :
  assert property (@(posedge aclk) disable iff (!aresetn)
      tile_release |-> (release_owed && (tile_release_half == oldest_release_half)))
  else $error("%m: tile release of half %0d not owed", $sampled(tile_release_half));

  busy_only_advancing :
  assert property (@(posedge aclk) disable iff (!aresetn) array_busy |-> tile_rd_advance)
  else $error("%m: busy in a stalled cycle");

endmodule
