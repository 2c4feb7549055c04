// Compounder unit testbench

`include "ill_pwb_defs.vh"

module tb_compound;

  localparam int LANES = `ILL_PWB_LANES;
  localparam int SUM_W = `ILL_PWB_LANE_SUM_W;
  localparam int OUT_W = `ILL_PWB_OUT_W;
  localparam int WORD_W = `ILL_PWB_ACC_WORD_W;
  localparam int WATCHDOG_CYCLES = 20000;
  localparam int REPORT_LIMIT = 20;
  localparam int SETTLE_CYCLES = 8;
  localparam int ROW_CHOICES = 7;
  localparam int ANGLE_CHOICES = 4;
  localparam int RATE_SLACK_CYCLES = 24;

  // Extreme lane sums the taps can make, 128 channels of weight 255
  localparam int SUM_LIMIT = 128 * 255 * 32768;
  localparam int SUM_HIGHEST = 128 * 255 * 32767;

  logic aclk = 1'b0;
  logic aresetn = 1'b0;
  logic [`ILL_PWB_CFG_W-1:0] cfg = '0;
  logic job_flush = 1'b0;
  logic cpass_valid = 1'b0;
  logic cpass_ready;
  logic [`ILL_PWB_PD_W-1:0] cpass_data = '0;
  logic sum_valid = 1'b0;
  logic sum_ready;
  logic [SUM_W-1:0] sum0 = '0;
  logic [SUM_W-1:0] sum1 = '0;
  logic sum_last = 1'b0;
  logic [LANES-1:0] pix_valid;
  logic [LANES-1:0] pix_ready = '0;
  logic [LANES*OUT_W-1:0] pix_data;
  logic [`ILL_PWB_SATURATED_W-1:0] saturated;

  always #1 aclk = !aclk;

  ill_pwb_compound u_dut (
      .aclk(aclk),
      .aresetn(aresetn),
      .cfg(cfg),
      .cfg_apod('0),
      .job_flush(job_flush),
      .s_cpass_valid(cpass_valid),
      .s_cpass_ready(cpass_ready),
      .s_cpass_data(cpass_data),
      .s_sum_valid(sum_valid),
      .s_sum_ready(sum_ready),
      .s_sum0(sum0),
      .s_sum1(sum1),
      .s_sum_last(sum_last),
      .m_pix_valid(pix_valid),
      .m_pix_ready(pix_ready),
      .m_pix_data(pix_data),
      .saturated(saturated)
  );

  // Stimulus and expected pixels of the running job
  logic [`ILL_PWB_PD_W-1:0] pass_q[$];
  logic [2*SUM_W:0] row_q[$];
  logic [OUT_W-1:0] pixel_q[LANES][$];
  int saturated_expected;

  // Traffic rates in percent
  int pass_rate;
  int sum_rate;
  int pix_rate[LANES];

  int cycle;
  int idle_cycles;
  int failures;
  int pixels_checked;
  int passed;
  int failed;
  int rows_sent;
  int hazard_cycles;
  int port_cycles;
  int job_rows;
  int job_cycles;
  bit drivers_on;
  int extreme_sign;

  task automatic fail(string message);
    failures++;
    if (failures <= REPORT_LIMIT) begin
      $error("%0s", message);
    end
  endtask

  // Reference arithmetic
  function automatic int angle_share(int sum, int round);
    return int'((longint'(sum) + (longint'(1) << (6 + round))) >>> (7 + round));
  endfunction

  function automatic int scale_pixel(int acc, int shift, output bit clamped);
    longint scaled;
    scaled  = (longint'(acc) + ((shift > 0) ? (longint'(1) << (shift - 1)) : 0)) >>> shift;
    clamped = (scaled > 32767) || (scaled < -32768);
    return clamped ? ((scaled > 0) ? 32767 : -32768) : int'(scaled);
  endfunction

  function automatic int ceil_log2(int value);
    int bits = 0;
    while ((1 << bits) < value) begin
      bits++;
    end
    return bits;
  endfunction

  // Draw a lane sum, often large enough to saturate
  function automatic int draw_sum(int round);
    int range_pick = $urandom_range(3);
    int magnitude;
    if (extreme_sign != 0) begin
      return (extreme_sign > 0) ? SUM_HIGHEST : -SUM_LIMIT;
    end
    case (range_pick)
      0: magnitude = SUM_LIMIT;
      1: magnitude = 1 << (17 + round);
      2: magnitude = 1 << (12 + round);
      default: magnitude = 1 << 7;
    endcase
    return int'($urandom_range(2 * magnitude)) - magnitude;
  endfunction

  // Queue the passes, rows and pixels of one job
  task automatic plan_job(int angles, int passes, int bands, int rows_choice[$], bit lane1_last,
                          int shift);
    int round = ceil_log2(angles);
    int rows;
    int acc[][][];
    int value;
    int sum[LANES];
    bit clamped;
    int pixel;
    logic [`ILL_PWB_PD_W-1:0] pass;

    cfg = '0;
    cfg[`ILL_PWB_CFG_ROUND] = round[`ILL_PWB_ROUND_W-1:0];
    cfg[`ILL_PWB_CFG_SHIFT] = shift[`ILL_PWB_SHIFT_W-1:0];
    saturated_expected = 0;
    for (int band = 0; band < bands; band++) begin
      rows = rows_choice[band];
      acc  = new[passes];
      for (int index = 0; index < passes; index++) begin
        acc[index] = new[rows];
        for (int row = 0; row < rows; row++) begin
          acc[index][row] = new[LANES];
        end
      end
      for (int angle = 0; angle < angles; angle++) begin
        for (int index = 0; index < passes; index++) begin
          bit lane1 = !(lane1_last && (index == passes - 1));
          pass = '0;
          pass[`ILL_PWB_PD_PASS] = index[`ILL_PWB_PASS_W-1:0];
          pass[`ILL_PWB_PD_ROWS] = rows[`ILL_PWB_ROWS_W-1:0];
          pass[`ILL_PWB_PD_LANE1] = lane1;
          pass[`ILL_PWB_PD_FIRST_ANGLE] = (angle == 0);
          pass[`ILL_PWB_PD_LAST_ANGLE] = (angle == angles - 1);
          pass[`ILL_PWB_PD_HALF_LAST] = (index == passes - 1);
          pass[`ILL_PWB_PD_JOB_LAST] = (band == bands - 1) && (angle == angles - 1) &&
              (index == passes - 1);
          pass[`ILL_PWB_PD_HALF] = angle[0];
          pass[`ILL_PWB_PD_KLO] = $urandom;
          pass_q.push_back(pass);
          for (int row = 0; row < rows; row++) begin
            for (int lane = 0; lane < LANES; lane++) begin
              sum[lane] = draw_sum(round);
              value = angle_share(sum[lane], round);
              acc[index][row][lane] = (angle == 0) ? value : acc[index][row][lane] + value;
              if ((angle == angles - 1) && ((lane == 0) || lane1)) begin
                pixel = scale_pixel(acc[index][row][lane], shift, clamped);
                pixel_q[lane].push_back(pixel[OUT_W-1:0]);
                saturated_expected += int'(clamped);
              end
            end
            row_q.push_back({row == rows - 1, sum[1][SUM_W-1:0], sum[0][SUM_W-1:0]});
          end
        end
      end
    end
  endtask

  // Pass descriptor driver
  always @(posedge aclk) begin
    if (!aresetn || job_flush || !drivers_on) begin
      cpass_valid <= 1'b0;
    end else if (!cpass_valid || cpass_ready) begin
      if ((pass_q.size() != 0) && ($urandom_range(99) < pass_rate)) begin
        cpass_valid <= 1'b1;
        cpass_data  <= pass_q.pop_front();
      end else begin
        cpass_valid <= 1'b0;
      end
    end
  end

  // Lane sum driver
  always @(posedge aclk) begin
    if (!aresetn || job_flush || !drivers_on) begin
      sum_valid <= 1'b0;
    end else if (!sum_valid || sum_ready) begin
      if ((row_q.size() != 0) && ($urandom_range(99) < sum_rate)) begin
        sum_valid <= 1'b1;
        {sum_last, sum1, sum0} <= row_q.pop_front();
        rows_sent++;
      end else begin
        sum_valid <= 1'b0;
      end
    end
  end

  // Count the cycles a read waits for the port or the previous angle's write
  always @(posedge aclk) begin
    if (u_dut.pass_valid_reg && !u_dut.pass_first_reg && u_dut.entry_room) begin
      hazard_cycles += int'(u_dut.word_hazard);
      port_cycles += int'(u_dut.write_now && !u_dut.word_hazard);
    end
  end

  // Check that every bank write is defined in every slot, the slots past a
  // pass's last row included
  logic [LANES-1:0] bank_written;

  assign bank_written = u_dut.acc_ce & {LANES{aresetn && u_dut.acc_we}};

  always @(posedge aclk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (bank_written[lane] && $isunknown(u_dut.acc_wdata[lane*WORD_W+:WORD_W])) begin
        fail($sformatf(
             "cycle %0d: lane %0d word %0d written with unknown bits", cycle, lane, u_dut.acc_addr
             ));
      end
    end
  end

  // Pixel sink
  always @(posedge aclk) begin
    cycle++;
    idle_cycles++;
    for (int lane = 0; lane < LANES; lane++) begin
      if (aresetn && !job_flush && pix_valid[lane] && pix_ready[lane]) begin
        idle_cycles = 0;
        if (pixel_q[lane].size() == 0) begin
          fail($sformatf(
               "cycle %0d: lane %0d pixel %0d not expected",
               cycle,
               lane,
               $signed(
                   pix_data[lane*OUT_W+:OUT_W]
               )
               ));
        end else begin
          if (pix_data[lane*OUT_W+:OUT_W] !== pixel_q[lane][0]) begin
            fail($sformatf(
                 "cycle %0d: lane %0d pixel %0d, expected %0d",
                 cycle,
                 lane,
                 $signed(
                     pix_data[lane*OUT_W+:OUT_W]
                 ),
                 $signed(
                     pixel_q[lane][0]
                 )
                 ));
          end
          void'(pixel_q[lane].pop_front());
          pixels_checked++;
        end
      end
      pix_ready[lane] <= aresetn && ($urandom_range(99) < pix_rate[lane]);
    end
    if (sum_valid && sum_ready) begin
      idle_cycles = 0;
    end
  end

  // Run one job to its last pixel and check the saturation count
  task automatic run_job(string name, int angles, int passes, int rows_choice[$], bit lane1_last,
                         int shift, int pass_percent, int sum_percent, int pix_percent,
                         int pix1_percent = -1);
    int start_cycle = cycle;
    int start_rows = rows_sent;
    int start_failures = failures;
    int pixels;

    plan_job(angles, passes, rows_choice.size(), rows_choice, lane1_last, shift);
    pixels = pixel_q[0].size() + pixel_q[1].size();
    $display("[%0s] cycle %0d: %0d angles, %0d passes, rows %p, shift %0d, %0d pixels", name,
             cycle, angles, passes, rows_choice, shift, pixels);
    pass_rate = pass_percent;
    sum_rate = sum_percent;
    pix_rate[0] = pix_percent;
    pix_rate[1] = (pix1_percent < 0) ? pix_percent : pix1_percent;
    drivers_on = 1'b1;
    idle_cycles = 0;
    while ((pixel_q[0].size() != 0) || (pixel_q[1].size() != 0) || (row_q.size() != 0)) begin
      @(posedge aclk);
      if (idle_cycles > WATCHDOG_CYCLES) begin
        fail($sformatf(
             "[%0s] stuck at cycle %0d with %0d rows and %0d + %0d pixels left",
             name,
             cycle,
             row_q.size(),
             pixel_q[0].size(),
             pixel_q[1].size()
             ));
        break;
      end
    end
    repeat (SETTLE_CYCLES) @(posedge aclk);
    if (int'(saturated) != saturated_expected) begin
      fail($sformatf("[%0s] %0d pixels saturated, expected %0d", name, saturated, saturated_expected
           ));
    end
    $display("[%0s] done at cycle %0d: %0d rows in %0d cycles, %0d saturated, %0d failures", name,
             cycle, rows_sent - start_rows, cycle - start_cycle, saturated,
             failures - start_failures);
    job_rows   = rows_sent - start_rows;
    job_cycles = cycle - start_cycle;
    count_job(start_failures);
  endtask

  // Check that the last job took a row a cycle, apart from its fill and drain
  function automatic void check_rate(string name);
    if (job_cycles > job_rows + RATE_SLACK_CYCLES) begin
      failures++;
      failed++;
      passed--;
      $error("[%0s] %0d rows took %0d cycles", name, job_rows, job_cycles);
    end
  endfunction

  function automatic void count_job(int start_failures);
    if (failures == start_failures) begin
      passed++;
    end else begin
      failed++;
    end
  endfunction

  // Stop a job part way and flush it
  task automatic flush_job(int angles, int passes, int rows_choice[$]);
    int start_failures = failures;
    int pixels;

    plan_job(angles, passes, rows_choice.size(), rows_choice, 1'b0, 4);
    pixels = pixel_q[0].size() / 2;
    $display("[flush] cycle %0d: flush after about %0d pixels of lane 0", cycle, pixels);
    pass_rate = 90;
    sum_rate = 90;
    pix_rate[0] = 70;
    pix_rate[1] = 40;
    drivers_on = 1'b1;
    idle_cycles = 0;
    while ((pixel_q[0].size() > pixels) && (idle_cycles <= WATCHDOG_CYCLES)) begin
      @(posedge aclk);
    end
    if (idle_cycles > WATCHDOG_CYCLES) begin
      fail($sformatf("[flush] stuck at cycle %0d with %0d pixels of lane 0 left", cycle, pixel_q[0].size()));
    end
    job_flush <= 1'b1;
    drivers_on = 1'b0;
    @(posedge aclk);
    job_flush <= 1'b0;
    pass_q.delete();
    row_q.delete();
    pixel_q[0].delete();
    pixel_q[1].delete();
    @(posedge aclk);
    if ((pix_valid != '0) || (saturated != '0)) begin
      fail($sformatf(
           "[flush] cycle %0d: pixels %b and count %0d after the flush", cycle, pix_valid, saturated
           ));
    end
    repeat (SETTLE_CYCLES) @(posedge aclk);
    $display("[flush] done at cycle %0d", cycle);
    count_job(start_failures);
  endtask

  int rows_pick[$];
  int passes;
  int angle_pick[ANGLE_CHOICES] = '{1, 2, 3, 16};
  int row_pick[ROW_CHOICES] = '{1, 2, 3, 4, 5, 257, 512};

  initial begin
    drivers_on = 1'b0;
    repeat (4) @(posedge aclk);
    aresetn <= 1'b1;
    repeat (2) @(posedge aclk);

    // Bands of part words straight after reset, before any earlier job has
    // filled every slot: one column without lane 1, then 4 and 128 passes of
    // one word, the last pass without lane 1
    run_job("lane0-first", 2, 1, '{30}, 1'b1, 6, 100, 100, 100);
    run_job("part-word", 4, 4, '{3}, 1'b1, 0, 100, 100, 100);
    run_job("wide-part-word", 2, 128, '{3}, 1'b1, 2, 80, 90, 70);

    // One pass of one word per band, with the output stalled
    run_job("one-pass-stalled", 3, 1, '{1, 2, 3, 1, 3, 2}, 1'b1, 1, 100, 100, 5);
    run_job("one-pass-stalled-16", 16, 1, '{3, 1, 2}, 1'b0, 3, 100, 100, 3, 20);
    run_job("two-passes-stalled", 5, 2, '{2, 3, 1}, 1'b0, 2, 100, 100, 10);

    // Full rate, for the throughput figures
    run_job("rate", 3, 2, '{512}, 1'b0, 8, 100, 100, 100);
    check_rate("rate");
    run_job("rate-z2", 3, 8, '{2, 2}, 1'b0, 8, 100, 100, 100);
    check_rate("rate-z2");

    // Every angle count against every row count
    foreach (angle_pick[a]) begin
      foreach (row_pick[r]) begin
        passes = (row_pick[r] > 5) ? 1 + $urandom_range(3) : 1 + $urandom_range(6);
        rows_pick = '{row_pick[r], row_pick[$urandom_range(ROW_CHOICES-1)]};
        run_job($sformatf("a%0d-z%0d", angle_pick[a], row_pick[r]), angle_pick[a], passes,
                rows_pick, $urandom_range(1), $urandom_range(15), 30 + $urandom_range(70),
                30 + $urandom_range(70), 20 + $urandom_range(80));
      end
    end

    // Short bands that wait on the previous angle's writes
    run_job("hazard-1", 16, 1, '{1, 4, 1, 3}, 1'b0, 0, 100, 100, 100);
    run_job("hazard-5", 16, 1, '{20, 17, 5}, 1'b1, 2, 100, 100, 100);
    run_job("hazard-6", 4, 3, '{8, 5, 4}, 1'b0, 2, 100, 100, 100);

    // Largest sums of either sign, where the accumulator comes closest to its limit
    extreme_sign = 1;
    run_job("highest", 16, 2, '{6}, 1'b0, 0, 100, 100, 100);
    run_job("highest-1", 1, 2, '{6}, 1'b0, 15, 100, 100, 100);
    extreme_sign = -1;
    run_job("lowest", 16, 2, '{6}, 1'b0, 15, 100, 100, 100);
    run_job("lowest-3", 3, 2, '{6}, 1'b0, 0, 100, 100, 100);
    extreme_sign = 0;

    // Long stall on one lane
    run_job("lane1-slow", 2, 2, '{257}, 1'b0, 3, 100, 100, 100, 5);

    // Whole bank
    run_job("full-bank", 2, 64, '{512}, 1'b1, 9, 100, 100, 90);
    run_job("many-passes", 3, 100, '{3, 1, 2}, 1'b1, 1, 80, 80, 80);

    // Flush part way, then run on
    flush_job(3, 4, '{257, 5});
    run_job("after-flush", 2, 3, '{9, 4}, 1'b0, 5, 70, 70, 70);

    $display("coverage: %0d pixels, reads held %0d cycles for the previous angle, %0d for the port",
             pixels_checked, hazard_cycles, port_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
