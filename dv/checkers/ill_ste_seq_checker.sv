// Sequencer checker

`include "ill_ste_defs.vh"

module ill_ste_seq_checker (
    input logic aclk,
    input logic aresetn,

    // Ports
    input logic s_job_valid,
    input logic s_job_ready,
    input logic job_done,
    input logic [1:0] job_done_outcome,
    input logic job_flush,
    input logic m_rd_desc_valid,
    input logic m_rd_desc_ready,
    input logic [`ILL_RDD_W-1:0] m_rd_desc_data,
    input logic m_fill_desc_valid,
    input logic m_fill_desc_ready,
    input logic [`ILL_FILL_W-1:0] m_fill_desc_data,
    input logic fill_done,
    input logic fill_done_search,
    input logic fill_done_half,
    input logic m_kdesc_valid,
    input logic m_kdesc_ready,
    input logic [`ILL_KD_W-1:0] m_kdesc_data,
    input logic tile_release,
    input logic tile_release_half,
    input logic s_result_valid,
    input logic s_result_ready,
    input logic [`ILL_KR_W-1:0] s_result_data,
    input logic m_result_valid,
    input logic m_result_ready,
    input logic [`ILL_KR_W-1:0] m_result_data,
    input logic [`ILL_SC_W-1:0] strain_cfg,
    input logic m_wr_desc_valid,
    input logic m_wr_desc_ready,
    input logic [`ILL_WRD_W-1:0] m_wr_desc_data,
    input logic dma_error,
    input logic wr_done,

    // Internal state
    input logic issue_enable,
    input logic finest_level,
    input logic level_run,
    input logic job_finish,
    input logic [`ILL_KERNEL_IDX_W-1:0] result_count,
    input logic field_wr_valid,
    input logic field_wr_select,
    input logic field_rd_valid,
    input logic field_rd_select,
    input logic centre_push,
    input logic centre_push_ready,
    input logic kdesc_push,
    input logic kdesc_push_ready,
    input logic plan_decide,
    input logic plan_open,
    input logic [$clog2(`ILL_TILE_MAX_KERNELS+1)-1:0] plan_count,
    input logic [`ILL_PITCH_W+`ILL_LINES_W-1:0] plan_ref_area,
    input logic [`ILL_PITCH_W+`ILL_LINES_W-1:0] plan_search_area,
    input logic [1:0] half_busy
);

  logic rd_push;
  logic fill_push;
  logic kdesc_pop;
  logic [1:0] half_owned_reg;
  logic last_tile_half_reg;
  logic tile_seen_reg;
  logic [1:0] half_fills_reg[0:1];
  logic fill_search_next_reg;
  logic job_running_reg;
  logic config_fixed_reg;

  assign rd_push   = m_rd_desc_valid && m_rd_desc_ready;
  assign fill_push = m_fill_desc_valid && m_fill_desc_ready;
  assign kdesc_pop = m_kdesc_valid && m_kdesc_ready;

  // Track jobs
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      job_running_reg  <= 1'b0;
      config_fixed_reg <= 1'b0;
    end else begin
      if (s_job_valid && s_job_ready) begin
        job_running_reg <= 1'b1;
      end else if (job_done) begin
        job_running_reg <= 1'b0;
      end
      if (m_wr_desc_valid && m_wr_desc_ready) begin
        config_fixed_reg <= 1'b1;
      end else if (job_done) begin
        config_fixed_reg <= 1'b0;
      end
    end
  end

  // Track half ownership seen at the ports
  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      half_owned_reg <= 2'b00;
      half_fills_reg[0] <= 2'd0;
      half_fills_reg[1] <= 2'd0;
      fill_search_next_reg <= 1'b0;
      tile_seen_reg <= 1'b0;
      last_tile_half_reg <= 1'b0;
    end else begin
      if (fill_push && !m_fill_desc_data[`ILL_FILL_SEARCH]) begin
        tile_seen_reg <= 1'b1;
        last_tile_half_reg <= m_fill_desc_data[`ILL_FILL_HALF];
      end
      if (fill_push) begin
        fill_search_next_reg <= !m_fill_desc_data[`ILL_FILL_SEARCH];
        if (!m_fill_desc_data[`ILL_FILL_SEARCH]) begin
          half_owned_reg[m_fill_desc_data[`ILL_FILL_HALF]] <= 1'b1;
        end
      end
      if (fill_done) begin
        half_fills_reg[fill_done_half] <= half_fills_reg[fill_done_half] + 2'd1;
      end
      if (tile_release) begin
        half_owned_reg[tile_release_half] <= 1'b0;
        half_fills_reg[tile_release_half] <= 2'd0;
      end
    end
  end

  // Output handshakes
  ill_handshake_checker #(
      .DATA_W(`ILL_RDD_W)
  ) u_rd_desc_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .valid(m_rd_desc_valid),
      .ready(m_rd_desc_ready),
      .data(m_rd_desc_data)
  );

  ill_handshake_checker #(
      .DATA_W(`ILL_FILL_W)
  ) u_fill_desc_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .valid(m_fill_desc_valid),
      .ready(m_fill_desc_ready),
      .data(m_fill_desc_data)
  );

  ill_handshake_checker #(
      .DATA_W(`ILL_KD_W)
  ) u_kdesc_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .valid(m_kdesc_valid),
      .ready(m_kdesc_ready),
      .data(m_kdesc_data)
  );

  ill_handshake_checker #(
      .DATA_W(`ILL_WRD_W)
  ) u_wr_desc_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .valid(m_wr_desc_valid),
      .ready(m_wr_desc_ready),
      .data(m_wr_desc_data)
  );

  ill_handshake_checker #(
      .DATA_W(`ILL_KR_W)
  ) u_result_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .valid(m_result_valid),
      .ready(m_result_ready),
      .data(m_result_data)
  );

  // Jobs, flush and completion
  job_taken_when_idle :
  assert property (@(posedge aclk) disable iff (!aresetn) (s_job_ready && !job_done) |-> !job_running_reg)
  else $error("%m: job ready while a job runs");

  done_is_pulse :
  assert property (@(posedge aclk) disable iff (!aresetn) job_done |=> !job_done)
  else $error("%m: job done longer than one cycle");

  done_outcome_known :
  assert property (@(posedge aclk) disable iff (!aresetn) job_done |-> ((job_done_outcome == `ILL_OUTCOME_DONE) || (job_done_outcome == `ILL_OUTCOME_ABORTED)))
  else $error("%m: job done without an outcome");

  flush_is_pulse :
  assert property (@(posedge aclk) disable iff (!aresetn) job_flush |=> !job_flush)
  else $error("%m: flush longer than one cycle");

  flush_then_abort :
  assert property (@(posedge aclk) disable iff (!aresetn) job_flush |=> (job_done && (job_done_outcome == `ILL_OUTCOME_ABORTED)))
  else $error("%m: flush not followed by an aborted completion");

  abort_after_flush :
  assert property (@(posedge aclk) disable iff (!aresetn) (job_done && (job_done_outcome == `ILL_OUTCOME_ABORTED)) |-> $past(
      job_flush
  ))
  else $error("%m: aborted completion without a flush");

  flush_clears_outputs :
  assert property (@(posedge aclk) disable iff (!aresetn) job_flush |=> (!m_rd_desc_valid && !m_fill_desc_valid && !m_kdesc_valid && !m_wr_desc_valid && !m_result_valid))
  else $error("%m: descriptor or result still valid after flush");

  config_stable :
  assert property (@(posedge aclk) disable iff (!aresetn) (config_fixed_reg && !job_done) |=> $stable(
      strain_cfg
  ))
  else $error("%m: strain configuration changed during a job");

  write_done_at_finish :
  assert property (@(posedge aclk) disable iff (!aresetn) (wr_done && job_running_reg) |-> job_finish)
  else $error("%m: write completion before the last result");

  // Nothing new is issued while issue is off, from the cycle of an error on
  no_issue_after_error :
  assert property (@(posedge aclk) disable iff (!aresetn) dma_error |-> !issue_enable)
  else $error("%m: issue enabled in the cycle of an error");

  read_needs_issue :
  assert property (@(posedge aclk) disable iff (!aresetn) (!issue_enable && !m_rd_desc_valid) |=> !m_rd_desc_valid)
  else $error("%m: read descriptor issued while issue is off");

  fill_needs_issue :
  assert property (@(posedge aclk) disable iff (!aresetn) (!issue_enable && !m_fill_desc_valid) |=> !m_fill_desc_valid)
  else $error("%m: fill descriptor issued while issue is off");

  kdesc_needs_issue :
  assert property (@(posedge aclk) disable iff (!aresetn) (!issue_enable && !$past(
      m_kdesc_valid && !m_kdesc_ready
  )) |-> !m_kdesc_valid)
  else $error("%m: kernel descriptor presented while issue is off");

  // Halves
  fill_order :
  assert property (@(posedge aclk) disable iff (!aresetn) fill_push |-> (m_fill_desc_data[`ILL_FILL_SEARCH] == fill_search_next_reg))
  else $error("%m: fill descriptors out of reference, search order");

  fill_to_free_half :
  assert property (@(posedge aclk) disable iff (!aresetn) (fill_push && !m_fill_desc_data[`ILL_FILL_SEARCH]) |-> !half_owned_reg[m_fill_desc_data[`ILL_FILL_HALF]])
  else $error("%m: fill issued to a busy half");

  search_to_own_half :
  assert property (@(posedge aclk) disable iff (!aresetn) (fill_push && m_fill_desc_data[`ILL_FILL_SEARCH]) |-> half_owned_reg[m_fill_desc_data[`ILL_FILL_HALF]])
  else $error("%m: search fill to a half without its reference fill");

  kdesc_after_fills :
  assert property (@(posedge aclk) disable iff (!aresetn) kdesc_pop |-> (half_fills_reg[m_kdesc_data[`ILL_KD_HALF]] == 2'd2))
  else $error("%m: kernel descriptor before both fills of its half");

  release_owned_half :
  assert property (@(posedge aclk) disable iff (!aresetn) tile_release |-> half_busy[tile_release_half])
  else $error("%m: release of a free half");

  fill_done_owned_half :
  assert property (@(posedge aclk) disable iff (!aresetn) fill_done |-> half_busy[fill_done_half])
  else $error("%m: fill done for a free half");

  halves_agree :
  assert property (@(posedge aclk) disable iff (!aresetn) (half_owned_reg & ~half_busy) == 2'b00)
  else $error("%m: a half in use at the ports is free inside");

  halves_free_at_start :
  assert property (@(posedge aclk) disable iff (!aresetn) (s_job_valid && s_job_ready) |-> (half_busy == 2'b00))
  else $error("%m: a half still busy when a job starts");

  // Results
  results_in_order :
  assert property (@(posedge aclk) disable iff (!aresetn) (s_result_valid && s_result_ready && level_run) |-> (s_result_data[`ILL_KR_INDEX] == result_count))
  else
    $error(
        "%m: result %0d out of order, expected %0d",
        $sampled(
            s_result_data[`ILL_KR_INDEX]
        ),
        $sampled(
            result_count
        )
    );

  forward_only_finest :
  assert property (@(posedge aclk) disable iff (!aresetn) (field_wr_valid && job_running_reg) |-> !finest_level)
  else $error("%m: field written at the finest level");

  // Internal queues and RAMs
  field_port_free :
  assert property (@(posedge aclk) disable iff (!aresetn) (field_wr_valid && field_rd_valid) |-> (field_wr_select != field_rd_select))
  else $error("%m: field RAM read and written in one cycle");

  centre_credit :
  assert property (@(posedge aclk) disable iff (!aresetn) centre_push |-> centre_push_ready)
  else $error("%m: centre pushed into a full queue");

  kdesc_room :
  assert property (@(posedge aclk) disable iff (!aresetn) kdesc_push |-> kdesc_push_ready)
  else $error("%m: kernel descriptor queue full");

  tile_cap :
  assert property (@(posedge aclk) disable iff (!aresetn) plan_count < `ILL_TILE_MAX_KERNELS)
  else $error("%m: open tile holds %0d kernels", $sampled(plan_count));

  lone_kernel_fits :
  assert property (@(posedge aclk) disable iff (!aresetn) (plan_decide && !plan_open) |-> ((plan_ref_area <= `ILL_REF_WORDS) && (plan_search_area <= `ILL_SEARCH_WORDS)))
  else $error("%m: one kernel does not fit a tile");

  // Ping-pong: each tile fills the half the previous tile did not, so fills overlap compute
  tiles_alternate_halves :
  assert property (@(posedge aclk) disable iff (!aresetn) (fill_push && !m_fill_desc_data[`ILL_FILL_SEARCH] && tile_seen_reg) |-> (m_fill_desc_data[`ILL_FILL_HALF] != last_tile_half_reg))
  else $error("%m: two tiles in a row fill half %0d", $sampled(last_tile_half_reg));

endmodule
