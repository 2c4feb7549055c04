// Strain estimator checker

`include "ill_ste_defs.vh"

module ill_ste_strain_checker (
    input logic aclk,
    input logic aresetn,
    input logic job_flush,
    input logic s_result_valid,
    input logic s_result_ready,
    input logic [`ILL_KR_W-1:0] s_result_data,
    input logic m_record_valid,
    input logic m_record_ready,
    input logic [`ILL_REC_W-1:0] m_record_data,
    input logic [5:0] stored,
    input logic [1:0] pending,
    input logic [1:0] slope_count,
    input logic slope_push,
    input logic slope_ready,
    input logic [4:0] entered_count,
    input logic [8:0] sum_t,
    input logic [13:0] sum_tt
);

  localparam int CAPACITY = `ILL_MAX_STRAIN_WIN;
  localparam int SLOPE_DEPTH = 2;
  localparam int MAX_SUM_T = 465;
  localparam int MAX_SUM_TT = 9455;

  int results_reg;
  int records_reg;

  // Count results in and records out since the last flush
  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      results_reg <= 0;
      records_reg <= 0;
    end else begin
      results_reg <= results_reg + int'(s_result_valid && s_result_ready);
      records_reg <= records_reg + int'(m_record_valid && m_record_ready);
    end
  end

  // Expect the records in the order of their results, each with its own fields
  localparam int OWN_W = `ILL_DISP_L_W + `ILL_NCC_W + 2;

  logic [OWN_W-1:0] expected[$];
  logic [OWN_W-1:0] result_own;
  logic [OWN_W-1:0] record_own;
  logic [OWN_W-1:0] expected_head;
  int expected_count;

  assign result_own = {
    s_result_data[`ILL_KR_DISP_L],
    s_result_data[`ILL_KR_NCC],
    s_result_data[`ILL_KR_ZERO],
    s_result_data[`ILL_KR_EDGE]
  };
  assign record_own = {
    m_record_data[`ILL_REC_DISP_L],
    m_record_data[`ILL_REC_NCC],
    m_record_data[`ILL_REC_FLAG_ZERO],
    m_record_data[`ILL_REC_FLAG_EDGE]
  };

  always_comb begin
    expected_count = expected.size();
    expected_head  = (expected_count == 0) ? '0 : expected[0];
  end

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      expected.delete();
    end else begin
      if (m_record_valid && m_record_ready && (expected.size() != 0)) begin
        void'(expected.pop_front());
      end
      if (s_result_valid && s_result_ready) begin
        expected.push_back(result_own);
      end
    end
  end

  // Stream handshakes
  ill_handshake_checker #(
      .DATA_W(`ILL_KR_W)
  ) u_result_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .valid(s_result_valid),
      .ready(s_result_ready),
      .data(s_result_data)
  );

  ill_handshake_checker #(
      .DATA_W(`ILL_REC_W)
  ) u_record_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .valid(m_record_valid),
      .ready(m_record_ready),
      .data(m_record_data)
  );

  flush_empties :
  assert property (@(posedge aclk) disable iff (!aresetn) job_flush |=> (!m_record_valid && (stored == 0)))
  else $error("%m: record or result left after a flush");

  // Never more records than results
  records_follow_results :
  assert property (@(posedge aclk) disable iff (!aresetn) records_reg <= results_reg)
  else $error("%m: %0d records for %0d results", $sampled(records_reg), $sampled(results_reg));

  // One record per result, in raster order
  record_in_place :
  assert property (@(posedge aclk) disable iff (!aresetn) (m_record_valid && m_record_ready) |-> ((expected_count != 0) && (record_own == expected_head)))
  else
    $error(
        "%m: record %0d holds fields %h, expected %h",
        $sampled(
            records_reg
        ),
        $sampled(
            record_own
        ),
        $sampled(
            expected_head
        )
    );

  // Storage bounds
  results_held :
  assert property (@(posedge aclk) disable iff (!aresetn) stored <= CAPACITY)
  else $error("%m: %0d results held", $sampled(stored));

  full_window_stalls :
  assert property (@(posedge aclk) disable iff (!aresetn) (stored == CAPACITY) |-> !s_result_ready)
  else $error("%m: result ready with the window buffer full");

  slope_fifo_never_full_on_push :
  assert property (@(posedge aclk) disable iff (!aresetn) slope_push |-> slope_ready)
  else $error("%m: slope pushed into a full FIFO");

  pending_in_range :
  assert property (@(posedge aclk) disable iff (!aresetn) (pending <= SLOPE_DEPTH) && (slope_count <= pending))
  else
    $error("%m: %0d slopes pending with %0d in the FIFO", $sampled(pending), $sampled(slope_count));

  sums_in_range :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (entered_count <= CAPACITY) && (sum_t <= MAX_SUM_T) && (sum_tt <= MAX_SUM_TT))
  else
    $error(
        "%m: window sums out of range: n %0d, St %0d, Stt %0d",
        $sampled(
            entered_count
        ),
        $sampled(
            sum_t
        ),
        $sampled(
            sum_tt
        )
    );

  // Record fields
  masked_strain_zero :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (m_record_valid && m_record_data[`ILL_REC_FLAG_MASKED]) |-> (m_record_data[`ILL_REC_STRAIN] == '0))
  else
    $error("%m: masked record with strain %0d", $sampled($signed(m_record_data[`ILL_REC_STRAIN])));

endmodule
