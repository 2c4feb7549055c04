// Beamformer test plan cover points

`include "ill_pwb_defs.vh"

module ill_pwb_cover (
    input logic aclk,
    input logic aresetn,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic m_axi_rlast,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [1:0] m_axi_bresp,
    input logic job_start,
    input logic job_done,
    input logic [`ILL_PWB_DONE_STATUS_W-1:0] done_status,
    input logic plan_valid,
    input logic [`ILL_PWB_BANDS_W-1:0] plan_bands,
    input logic submit,
    input logic queue_full,
    input logic submit_misaligned,
    input logic [`ILL_PWB_QUEUE_COUNT_W-1:0] queue_count,
    input logic queue_halted,
    input logic resume,
    input logic flush,
    input logic pop,
    input logic abort,
    input logic fill_valid,
    input logic fill_ready,
    input logic [`ILL_PWB_FD_W-1:0] fill_data,
    input logic pass_valid,
    input logic pass_ready,
    input logic [`ILL_PWB_PD_W-1:0] pass_data,
    input logic plan_low_valid,
    input logic [`ILL_PWB_ANGLE_W-1:0] plan_low_angle,
    input logic plan_low_below,
    input logic plan_emit,
    input logic [`ILL_PWB_ANGLE_W-1:0] plan_emit_angle,
    input logic read_issue,
    input logic read_page_tail,
    input logic read_split_last,
    input logic write_issue,
    input logic write_pick,
    input logic write_pick_last,
    input logic write_other_active,
    input logic [`ILL_ADDR_W-1:0] write_addr0,
    input logic [`ILL_ADDR_W-1:0] write_addr1,
    input logic [`ILL_PWB_ROWS_W:0] write_left0,
    input logic [`ILL_PWB_ROWS_W:0] write_left1,
    input logic error_first,
    input logic write_bursts_owed,
    input logic taps_row_start,
    input logic taps_row_half,
    input logic taps_read_half,
    input logic accumulator_pass_valid,
    input logic accumulator_entry_room,
    input logic accumulator_word_reads,
    input logic accumulator_word_hazard,
    input logic [`ILL_PWB_LANES-1:0] pixel_saturated
);

  localparam int MAX_READS = `ILL_AXI_MAX_READS;
  localparam int LONG_STALL = 1000;
  localparam int SPLIT_W = 8;
  localparam int PAGE_W = 12;

  logic [`ILL_PWB_CODE_W-1:0] done_code;
  logic read_error;
  logic write_error;
  logic fill_take;
  logic pass_take;

  assign done_code = done_status[`ILL_PWB_CODE_W-1:0];
  assign read_error = m_axi_rvalid && m_axi_rready && (m_axi_rresp != `ILL_AXI_RESP_OKAY);
  assign write_error = m_axi_bvalid && m_axi_bready && (m_axi_bresp != `ILL_AXI_RESP_OKAY);
  assign fill_take = fill_valid && fill_ready;
  assign pass_take = pass_valid && pass_ready;

  // Count reads outstanding, cycles a write beat has waited, and the first cycle after reset
  int reads_out;
  int w_wait;
  logic after_reset;

  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      reads_out <= 0;
      w_wait <= 0;
    end else begin
      reads_out <= reads_out + int'(m_axi_arvalid && m_axi_arready) -
          int'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      w_wait <= (m_axi_wvalid && !m_axi_wready) ? w_wait + 1 : 0;
    end
  end

  always_ff @(posedge aclk) begin
    after_reset <= !aresetn;
  end

  // Keep each angle's band bound below sample 0 from the planner's low step to its entry
  logic [`ILL_PWB_MAX_ANGLES-1:0] below_zero;

  always_ff @(posedge aclk) begin
    if (plan_low_valid) begin
      below_zero[plan_low_angle] <= plan_low_below;
    end
  end

  // Write burst of the column picked, and bytes left in the other column
  logic [`ILL_ADDR_W-1:0] pick_addr;
  logic [`ILL_ADDR_W-1:0] other_addr;
  logic [`ILL_PWB_ROWS_W:0] other_left;
  int other_room;

  assign pick_addr = write_pick ? write_addr1 : write_addr0;
  assign other_addr = write_pick ? write_addr0 : write_addr1;
  assign other_left = write_pick ? write_left0 : write_left1;
  assign other_room = (1 << SPLIT_W) - int'(other_addr[SPLIT_W-1:0]);

  // Plan
  job_one_band :
  cover property (@(posedge aclk) disable iff (!aresetn) plan_valid && (plan_bands == 1));

  job_several_bands :
  cover property (@(posedge aclk) disable iff (!aresetn) plan_valid && (plan_bands > 1));

  band_of_one_row :
  cover property (@(posedge aclk) disable iff (!aresetn) pass_take && (pass_data[`ILL_PWB_PD_ROWS] == 1));

  lone_pass_lane1_masked :
  cover property (@(posedge aclk) disable iff (!aresetn) pass_take && !pass_data[`ILL_PWB_PD_LANE1]);

  fill_without_recorded_sample :
  cover property (@(posedge aclk) disable iff (!aresetn) fill_take && fill_data[`ILL_PWB_FD_EMPTY]);

  band_crosses_sample_0 :
  cover property (@(posedge aclk) disable iff (!aresetn) plan_emit && below_zero[plan_emit_angle]);

  band_crosses_last_sample :
  cover property (@(posedge aclk) disable iff (!aresetn)
      fill_take && !fill_data[`ILL_PWB_FD_EMPTY] && (fill_data[`ILL_PWB_FD_COUNT] < `ILL_PWB_HALF_SAMPLES));

  // Entry rules
  code_angles :
  cover property (@(posedge aclk) disable iff (!aresetn) job_done && (done_code == `ILL_PWB_CODE_ANGLES));

  code_samples :
  cover property (@(posedge aclk) disable iff (!aresetn) job_done && (done_code == `ILL_PWB_CODE_SAMPLES));

  code_align :
  cover property (@(posedge aclk) disable iff (!aresetn) job_done && (done_code == `ILL_PWB_CODE_ALIGN));

  code_pitch :
  cover property (@(posedge aclk) disable iff (!aresetn) job_done && (done_code == `ILL_PWB_CODE_PITCH));

  code_columns :
  cover property (@(posedge aclk) disable iff (!aresetn) job_done && (done_code == `ILL_PWB_CODE_COLUMNS));

  code_rows :
  cover property (@(posedge aclk) disable iff (!aresetn) job_done && (done_code == `ILL_PWB_CODE_ROWS));

  code_aperture :
  cover property (@(posedge aclk) disable iff (!aresetn) job_done && (done_code == `ILL_PWB_CODE_APERTURE));

  code_out_stride :
  cover property (@(posedge aclk) disable iff (!aresetn) job_done && (done_code == `ILL_PWB_CODE_OUT_STRIDE));

  code_address :
  cover property (@(posedge aclk) disable iff (!aresetn) job_done && (done_code == `ILL_PWB_CODE_ADDRESS));

  code_row_a :
  cover property (@(posedge aclk) disable iff (!aresetn) job_done && (done_code == `ILL_PWB_CODE_ROW_A));

  code_col_a :
  cover property (@(posedge aclk) disable iff (!aresetn) job_done && (done_code == `ILL_PWB_CODE_COL_A));

  code_row_fit :
  cover property (@(posedge aclk) disable iff (!aresetn) job_done && (done_code == `ILL_PWB_CODE_ROW_FIT));

  // Queue and registers
  submit_refused_full :
  cover property (@(posedge aclk) disable iff (!aresetn) submit && queue_full);

  submit_refused_misaligned :
  cover property (@(posedge aclk) disable iff (!aresetn) submit && !queue_full && submit_misaligned);

  resume_while_halted :
  cover property (@(posedge aclk) disable iff (!aresetn) resume && queue_halted);

  resume_with_abort :
  cover property (@(posedge aclk) disable iff (!aresetn) resume && abort);

  pop_with_completion :
  cover property (@(posedge aclk) disable iff (!aresetn) pop && job_done);

  flush_at_job_start :
  cover property (@(posedge aclk) disable iff (!aresetn) flush && job_start);

  flush_drops_waiting_jobs :
  cover property (@(posedge aclk) disable iff (!aresetn) flush && (queue_count > 1));

  access_first_cycle_after_reset :
  cover property (@(posedge aclk) disable iff (!aresetn)
      after_reset && ((s_axil_arvalid && s_axil_arready) || (s_axil_awvalid && s_axil_awready)));

  // Memory master
  reads_outstanding_16 :
  cover property (@(posedge aclk) disable iff (!aresetn) reads_out == MAX_READS);

  read_burst_split_at_4kb :
  cover property (@(posedge aclk) disable iff (!aresetn) read_issue && read_page_tail && !read_split_last);

  write_burst_split_at_4kb :
  cover property (@(posedge aclk) disable iff (!aresetn)
      write_issue && !write_pick_last && (&pick_addr[PAGE_W-1:SPLIT_W]));

  write_other_column_follows :
  cover property (@(posedge aclk) disable iff (!aresetn)
      write_issue && write_pick_last && write_other_active && (int'(other_left) > other_room));

  write_data_held_1000_cycles :
  cover property (@(posedge aclk) disable iff (!aresetn) w_wait == LONG_STALL);

  read_error_response :
  cover property (@(posedge aclk) disable iff (!aresetn) read_error);

  write_error_response :
  cover property (@(posedge aclk) disable iff (!aresetn) write_error);

  read_and_write_error_same_cycle :
  cover property (@(posedge aclk) disable iff (!aresetn) read_error && write_error);

  abort_with_write_beats_owed :
  cover property (@(posedge aclk) disable iff (!aresetn) error_first && write_bursts_owed);

  // Datapath
  half_swap_during_write_stall :
  cover property (@(posedge aclk) disable iff (!aresetn)
      taps_row_start && (taps_row_half != taps_read_half) && m_axi_wvalid && !m_axi_wready);

  accumulator_read_waits_for_write :
  cover property (@(posedge aclk) disable iff (!aresetn)
      accumulator_pass_valid && accumulator_entry_room && accumulator_word_reads && accumulator_word_hazard);

  saturated_pixel :
  cover property (@(posedge aclk) disable iff (!aresetn) |pixel_saturated);

endmodule
