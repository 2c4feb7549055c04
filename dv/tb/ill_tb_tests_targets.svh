// Target measurements

    // Print one target figure in the form the test runner collects
    function void target_line(input string figure, input real value, input bit at_most, input real limit,
                              input string note);
      bit pass;
      pass = at_most ? (value <= limit) : (value >= limit);
      $display("target: %s %s %0.8g %s %0.8g %s%s", figure, BMODE ? "bmode" : "rf", value, at_most ? "<=" : ">=",
               limit, pass ? "PASS" : "MISS", (note == "") ? "" : {" ", note});
    endfunction

    // Reference job: 128 lines of 2,048 samples and 64 x 64 kernels spanning the frame
    function job_t reference_geometry();
      job_t job;
      job = default_job();
      job.samples = 2048;
      job.lines = 128;
      job.levels = LEVELS_MAX;
      job.window = 15;
      set_grid(job, 16, 32, 64, 0, 2, 64);
      set_level(job, 0, 16, 5, 2, 16, 4);
      if (BMODE) begin
        // The bmode build keeps the coarse and fine levels
        set_level(job, 1, 64, 5, 0, 4, 1);
      end else begin
        set_level(job, 1, 32, 5, 1, 8, 2);
        set_level(job, 2, 64, 5, 0, 4, 1);
      end
      return job;
    endfunction

    // Both frames on 4 KB boundaries at the natural stride
    function void aligned_frames(inout job_t job);
      longint unsigned span;
      job.stride = job.samples * SAMPLE_BYTES;
      span = longint'(job.stride) * longint'(job.lines);
      job.frame_a = alloc(span, 4096, 0);
      job.frame_b = alloc(span, 4096, 0);
    endfunction

    // Margins of the inset grid, the largest displacement plus half the largest kernel of any level
    function void match_margins(input job_t job, input real largest_a, input real largest_l, output int margin_z,
                                output int margin_x);
      int half_axial;
      int half_lateral;
      half_axial = 0;
      half_lateral = 0;
      for (int n = 0; n < job.levels; n++) begin
        if ((job.ka[n] << job.dlog[n]) / 2 > half_axial) half_axial = (job.ka[n] << job.dlog[n]) / 2;
        if (job.kl[n] / 2 > half_lateral) half_lateral = job.kl[n] / 2;
      end
      margin_z = int'($ceil(largest_a)) + half_axial;
      margin_x = int'($ceil(largest_l)) + half_lateral;
    endfunction

    // Counters of the last job against the throughput targets
    function void throughput_report(input job_t job, input longint beats[3]);
      longint total_beats;
      longint share;
      real busy_percent;
      string scope;
      total_beats = 0;
      for (int n = 0; n < job.levels; n++) total_beats += beats[n];
      scope = BMODE ? "(the rf target, for comparison)" : "";
      busy_percent = (counter_job == 0) ? 0.0 : 100.0 * real'(counter_busy) / real'(counter_job);
      $display("%s: %s build, %s", test_name, BMODE ? "bmode" : "rf", job_text(job));
      $display("%s: memory for the figures: %s", test_name, mem.traffic_text());
      $display("%s: JOB_CYCLES %0d, BUSY_CYCLES %0d", test_name, counter_job, counter_busy);
      target_line("job_cycles", real'(counter_job), 1'b1, real'(TARGET_JOB_CYCLES), scope);
      target_line("array_busy_percent", busy_percent, 1'b0, real'(TARGET_BUSY_PERCENT), scope);

      // Share the job target out to the levels by their array beats
      for (int n = 0; n < MAX_LEVELS; n++) begin
        if (n >= job.levels) begin
          $display("%s: LEVEL%0d_CYCLES %0d, level not used", test_name, n, counter_level[n]);
          continue;
        end
        share = (total_beats == 0) ? 0 : (TARGET_JOB_CYCLES * beats[n]) / total_beats;
        $display("%s: LEVEL%0d_CYCLES %0d for %0d array beats (%.1f%% busy), %s its share %0d of the job target",
                 test_name, n, counter_level[n], beats[n],
                 (counter_level[n] == 0) ? 0.0 : 100.0 * real'(beats[n]) / real'(counter_level[n]),
                 (longint'(counter_level[n]) <= share) ? "within" : "over", share);
      end
      check(longint'(counter_busy) == total_beats,
            $sformatf("BUSY_CYCLES %0d, the array beats of the levels sum to %0d", counter_busy, total_beats));
    endfunction

    // The reference job on speckle with a modest motion, under a fixed memory setting
    task test_reference_job();
      job_t job;
      job_ctx ctx;
      longint beats[3];
      job = reference_geometry();
      aligned_frames(job);
      set_stage("make the frames", 1000);
      speckle(job, 1638, 128, -10000, 30);
      place_result(job);
      mem.fixed_traffic(FIGURE_READ_LATENCY, FIGURE_B_DELAY);
      $display("%s: memory: %s", test_name, mem.traffic_text());
      ctx = new_job(job);
      submit_ok(ctx);
      for (int n = 0; n < MAX_LEVELS; n++) beats[n] = ste_model_level_beats(n);
      wait_jobs(budget(job));
      check(ctx.done, "reference job did not complete");
      throughput_report(job, beats);
    endtask

    // Add the records of the last job to the error sums against the double path, full grid at 0 and inset at 1
    function void accumulate_accuracy(input job_ctx ctx, input real tz, input real tx, input real strain,
                                      input int margin_z, input int margin_x, inout real sum_a[2],
                                      inout real sum_l[2], inout real worst_ncc[2], inout longint count[2],
                                      inout int apart[2]);
      longint unsigned got;
      real error_a;
      real error_l;
      real error_ncc;
      real match_z;
      int z;
      int x;
      int grids;
      for (int k = 0; k < ctx.count; k++) begin
        got = ste_mem_read64(ctx.job.result + 8 * longint'(k));
        z = ctx.job.z0 + (k % ctx.job.nz) * ctx.job.dz;
        x = ctx.job.x0 + (k / ctx.job.nz) * ctx.job.dx;
        grids = ((z >= margin_z) && (z <= ctx.job.samples - 1 - margin_z) && (x >= margin_x) &&
                 (x <= ctx.job.lines - 1 - margin_x)) ? 2 : 1;
        error_a = real'(rec_disp_a(got)) / 256.0 - ste_model_double_disp_a(k);
        error_l = real'(rec_disp_l(got)) / 256.0 - ste_model_double_disp_l(k);
        error_ncc = real'(rec_ncc(got)) / 32768.0 - ste_model_double_ncc(k);
        if (error_ncc < 0.0) error_ncc = -error_ncc;
        for (int g = 0; g < grids; g++) begin
          sum_a[g] += error_a * error_a;
          sum_l[g] += error_l * error_l;
          if (error_ncc > worst_ncc[g]) worst_ncc[g] = error_ncc;
          count[g]++;
        end

        // List every kernel where the two paths land on different peaks, with its true match
        if ((error_a * error_a > 0.25) || (error_l * error_l > 0.25) || (error_ncc > TARGET_NCC_ERROR)) begin
          for (int g = 0; g < grids; g++) apart[g]++;
          match_z = real'(z) + tz + strain * (real'(z) - real'(ctx.job.samples) / 2.0);
          $display("%s: apart: tag %0d kernel %0d at (%0d, %0d), %s, true match (%.2f, %.2f): fixed (%.3f, %.3f) NCC %.4f, double (%.3f, %.3f) NCC %.4f, flags %0d%0d%0d",
                   test_name, ctx.job.tag, k, z, x, (grids == 2) ? "inset" : "outside the inset grid", match_z,
                   real'(x) + tx, real'(rec_disp_a(got)) / 256.0, real'(rec_disp_l(got)) / 256.0,
                   real'(rec_ncc(got)) / 32768.0, ste_model_double_disp_a(k), ste_model_double_disp_l(k),
                   ste_model_double_ncc(k), got[2], got[1], got[0]);
        end
      end
    endfunction

    // The engine's records against the model's double path, reference levels on speckle at 20 dB SNR
    task test_accuracy_rtl();
      int motion_a[3] = '{3149, -1997, 6426};
      int motion_l[3] = '{154, -333, 563};
      int strain_ppm[3] = '{-10000, -20000, 5000};
      string grid_name[2] = '{"full", "inset"};
      real sum_a[2];
      real sum_l[2];
      real worst_ncc[2];
      real rms_a[2];
      real rms_l[2];
      real tz;
      real tx;
      real strain;
      longint count[2];
      int apart[2];
      int margin_z;
      int margin_x;
      job_t job;
      job_ctx ctx;
      for (int g = 0; g < 2; g++) begin
        sum_a[g] = 0.0;
        sum_l[g] = 0.0;
        worst_ncc[g] = 0.0;
        count[g] = 0;
        apart[g] = 0;
      end
      for (int c = 0; c < 3; c++) begin
        job = reference_geometry();
        aligned_frames(job);
        set_stage("make the frames", 1000);
        speckle(job, motion_a[c], motion_l[c], strain_ppm[c], 20);
        place_result(job);
        ctx = new_job(job);
        submit_ok(ctx);
        wait_jobs(budget(job));
        if (!ctx.done) continue;

        // Keep the true match of an inset kernel inside the frame
        tz = real'(motion_a[c]) / 256.0;
        tx = real'(motion_l[c]) / 256.0;
        strain = real'(strain_ppm[c]) * 1.0e-6;
        match_margins(job, ((tz < 0.0) ? -tz : tz) + ((strain < 0.0) ? -strain : strain) * real'(job.samples) / 2.0,
                      (tx < 0.0) ? -tx : tx, margin_z, margin_x);
        accumulate_accuracy(ctx, tz, tx, strain, margin_z, margin_x, sum_a, sum_l, worst_ncc, count, apart);
        $display("%s: case %0d, motion (%.2f, %.2f), strain %.3f, %0d kernels, inset margins %0d samples and %0d lines%s",
                 test_name, c, tz, tx, strain, ctx.count, margin_z, margin_x,
                 BMODE ? $sformatf(", mean window %0d", job.mean_window) : "");
      end
      check(count[1] > 0, "no inset record to measure");
      $display("%s: %0d records measured, %s", test_name, count[0],
               (failed == 0) ? "every one equal to the fixed-point model's" : "some differ from the fixed-point model");

      // Print the inset figures as the targets and the full-grid figures beside them
      for (int g = 1; g >= 0; g--) begin
        rms_a[g] = (count[g] == 0) ? 0.0 : $sqrt(sum_a[g] / real'(count[g]));
        rms_l[g] = (count[g] == 0) ? 0.0 : $sqrt(sum_l[g] / real'(count[g]));
        $display("%s: %s grid, %0d kernels, %0d more than half a sample or line, or 2^-10 in NCC, from the double path",
                 test_name, grid_name[g], count[g], apart[g]);
        target_line({"axial_rms_", grid_name[g]}, rms_a[g], 1'b1, TARGET_RMS, "sample against the double path");
        target_line({"lateral_rms_", grid_name[g]}, rms_l[g], 1'b1, TARGET_RMS, "line against the double path");
        target_line({"ncc_error_", grid_name[g]}, worst_ncc[g], 1'b1, TARGET_NCC_ERROR,
                    "worst peak NCC error against the double path");
      end
    endtask

    // One motion case, chosen by +MOTION, with 2% compression at 20 dB SNR, on the reference levels or on
    // kernels sized to the envelope's speckle
    task test_tracking_rtl(input bit sized);
      int motion_a[6] = '{40 * 256, -40 * 256, 40 * 256, -40 * 256, 6067, -2867};
      int motion_l[6] = '{3 * 256, -3 * 256, -3 * 256, 3 * 256, 358, -666};
      int strain_ppm;
      int motion;
      int margin_z;
      int margin_x;
      int hits;
      int strain_count;
      real strain;
      real tz;
      real tx;
      real z_ref;
      real truth_a;
      real fraction;
      real strain_sum;
      real mean_strain;
      real error_points;
      longint unsigned got;
      job_t job;
      job_ctx ctx;

      if (!$value$plusargs("MOTION=%d", motion)) motion = 0;
      if ((motion < 0) || (motion > 5)) $fatal(1, "%s: no motion case %0d", test_name, motion);
      if (sized && !BMODE) $fatal(1, "%s: the sized kernels are for envelope data, on the bmode build", test_name);
      strain_ppm = -20000;
      strain = real'(strain_ppm) * 1.0e-6;
      tz = real'(motion_a[motion]) / 256.0;
      tx = real'(motion_l[motion]) / 256.0;

      // Place the grid by the largest motion of the target, 40 samples and 3 lines with 2% strain
      job = reference_geometry();
      if (sized) begin
        // The rule's 8 by 4 cells of the 18.05 sample by 1.80 line cell that model_check speckle measures
        set_level(job, 0, 37, 9, 2, 16, 4);
        set_level(job, 1, 148, 9, 0, 4, 1);
      end
      z_ref = real'(job.samples) / 2.0;
      match_margins(job, 40.0 + 0.02 * z_ref, 3.0, margin_z, margin_x);
      job.z0 = margin_z;
      job.nz = 64;
      job.dz = (job.samples - 1 - 2 * margin_z) / (job.nz - 1);
      job.x0 = margin_x;
      job.dx = 2;
      job.nx = (job.lines - 1 - 2 * margin_x) / job.dx + 1;
      $display("%s: frame %0d x %0d, margins %0d samples and %0d lines (largest motion plus half a kernel), inset grid of %0d x %0d kernels",
               test_name, job.lines, job.samples, margin_z, margin_x, job.nz, job.nx);

      aligned_frames(job);
      set_stage("make the frames", 1000);
      speckle(job, motion_a[motion], motion_l[motion], strain_ppm, 20);
      place_result(job);
      ctx = new_job(job);
      submit_ok(ctx);
      wait_jobs(budget(job));
      check(ctx.done, "tracking job did not complete");
      if (!ctx.done) return;

      // Count kernels within one sample and one line of the truth, and sum the strain
      hits = 0;
      strain_count = 0;
      strain_sum = 0.0;
      for (int k = 0; k < ctx.count; k++) begin
        int iz;
        int ix;
        real got_a;
        real got_l;
        iz = k % job.nz;
        ix = k / job.nz;
        got = ste_mem_read64(job.result + 8 * longint'(k));
        truth_a = tz + strain * (real'(job.z0 + iz * job.dz) - z_ref);
        got_a = real'(rec_disp_a(got)) / 256.0;
        got_l = real'(rec_disp_l(got)) / 256.0;
        if ((got_a - truth_a <= 1.0) && (truth_a - got_a <= 1.0) && (got_l - tx <= 1.0) && (tx - got_l <= 1.0)) begin
          hits++;
        end else begin
          $display("%s: miss: kernel %0d (iz %0d, ix %0d), truth (%.2f, %.2f), got (%.2f, %.2f), NCC %.3f, flags %0d%0d%0d",
                   test_name, k, iz, ix, truth_a, tx, got_a, got_l, real'(rec_ncc(got)) / 32768.0, got[2], got[1],
                   got[0]);
        end
        if (!got[0]) begin
          strain_sum += real'(rec_strain(got)) / 4096.0;
          strain_count++;
        end
      end
      fraction = (ctx.count == 0) ? 0.0 : real'(hits) / real'(ctx.count);
      mean_strain = (strain_count == 0) ? 0.0 : strain_sum / real'(strain_count);
      error_points = 100.0 * ((mean_strain > strain) ? mean_strain - strain : strain - mean_strain);
      $display("%s: motion (%.2f, %.2f), strain %.3f, 20 dB SNR, %s%s", test_name, tz, tx, strain, job_text(job),
               BMODE ? $sformatf(", mean window %0d", job.mean_window) : "");
      $display("%s: %0d of %0d kernels within one sample, %0d misses", test_name, hits, ctx.count, ctx.count - hits);
      $display("%s: mean strain %.6f over %0d unmasked kernels, truth %.6f", test_name, mean_strain, strain_count,
               strain);
      target_line(sized ? "hit_fraction_sized" : "hit_fraction", fraction, 1'b0, TARGET_HIT_FRACTION,
                  $sformatf("of kernels within one sample and one line, motion (%.2f, %.2f)%s", tz, tx,
                            sized ? $sformatf(", kernel %0d x %0d", job.ka[1], job.kl[1]) : ""));
      target_line(sized ? "strain_error_points_sized" : "strain_error_points", error_points, 1'b1,
                  TARGET_STRAIN_POINTS,
                  $sformatf("percentage points of mean strain from truth, motion (%.2f, %.2f)", tz, tx));
    endtask
