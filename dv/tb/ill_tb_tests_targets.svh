// Target measurements

    function string verdict(input bit pass);
      return pass ? "PASS" : "MISS";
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

    // Subtract the mean envelope level of frame A, so the bmode samples have no large constant part
    function void mean_offset(inout job_t job);
      longint sum;
      longint unsigned word;
      if (!BMODE) return;
      sum = 0;
      for (int x = 0; x < job.lines; x++) begin
        for (int z = 0; z < job.samples; z += 8) begin
          word = ste_mem_read64(job.frame_a + longint'(x) * longint'(job.stride) + longint'(z));
          for (int b = 0; b < 8 && z + b < job.samples; b++) sum += longint'(word[8*b+:8]);
        end
      end
      job.offset = int'(sum / (longint'(job.lines) * longint'(job.samples)));
      $display("%s: bmode offset %0d, the mean envelope level of frame A", test_name, job.offset);
    endfunction

    // Counters of the last job against the throughput targets
    function void throughput_report(input job_t job, input longint beats[3]);
      longint total_beats;
      longint share;
      real busy_percent;
      string scope;
      total_beats = 0;
      for (int n = 0; n < job.levels; n++) total_beats += beats[n];
      scope = BMODE ? " (the rf target, for comparison)" : "";
      busy_percent = (counter_job == 0) ? 0.0 : 100.0 * real'(counter_busy) / real'(counter_job);
      $display("%s: %s build, %s", test_name, BMODE ? "bmode" : "rf", job_text(job));
      $display("%s: memory for the figures: %s", test_name, mem.traffic_text());
      $display("%s: JOB_CYCLES %0d, target <= %0d per frame pair%s: %s", test_name, counter_job,
               TARGET_JOB_CYCLES, scope, verdict(longint'(counter_job) <= TARGET_JOB_CYCLES));
      $display("%s: BUSY_CYCLES %0d, %.1f%% of JOB_CYCLES, target >= %0d%%%s: %s", test_name, counter_busy,
               busy_percent, TARGET_BUSY_PERCENT, scope, verdict(busy_percent >= real'(TARGET_BUSY_PERCENT)));

      // A level passes when it keeps within the job target shared out by array beats
      $display("%s: a level passes when its cycles stay within the job target shared out in proportion to its array beats",
               test_name);
      for (int n = 0; n < MAX_LEVELS; n++) begin
        if (n >= job.levels) begin
          $display("%s: LEVEL%0d_CYCLES %0d, level not used", test_name, n, counter_level[n]);
          continue;
        end
        share = (total_beats == 0) ? 0 : (TARGET_JOB_CYCLES * beats[n]) / total_beats;
        $display("%s: LEVEL%0d_CYCLES %0d for %0d array beats (%.1f%% busy), share of the job target %0d%s: %s",
                 test_name, n, counter_level[n], beats[n],
                 (counter_level[n] == 0) ? 0.0 : 100.0 * real'(beats[n]) / real'(counter_level[n]), share, scope,
                 verdict(longint'(counter_level[n]) <= share));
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
      mean_offset(job);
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

    // Add the records of the last job to the error sums against the double path
    function void accumulate_accuracy(input job_ctx ctx, inout real sum_a, inout real sum_l, inout real worst_ncc,
                                      inout longint count, inout int apart);
      longint unsigned got;
      real error_a;
      real error_l;
      real error_ncc;
      for (int k = 0; k < ctx.count; k++) begin
        got = ste_mem_read64(ctx.job.result + 8 * longint'(k));
        error_a = real'(rec_disp_a(got)) / 256.0 - ste_model_double_disp_a(k);
        error_l = real'(rec_disp_l(got)) / 256.0 - ste_model_double_disp_l(k);
        error_ncc = real'(rec_ncc(got)) / 32768.0 - ste_model_double_ncc(k);
        sum_a += error_a * error_a;
        sum_l += error_l * error_l;
        if (error_ncc < 0.0) error_ncc = -error_ncc;
        if (error_ncc > worst_ncc) worst_ncc = error_ncc;
        count++;

        // List the kernels where the two paths land on different peaks
        if ((error_a * error_a > 0.25) || (error_l * error_l > 0.25) || (error_ncc > TARGET_NCC_ERROR)) begin
          apart++;
          if (apart <= REPORT_LIMIT) begin
            $display("%s: tag %0d kernel %0d: fixed (%.3f, %.3f) NCC %.4f, double (%.3f, %.3f) NCC %.4f, flags %0d%0d%0d",
                     test_name, ctx.job.tag, k, real'(rec_disp_a(got)) / 256.0, real'(rec_disp_l(got)) / 256.0,
                     real'(rec_ncc(got)) / 32768.0, ste_model_double_disp_a(k), ste_model_double_disp_l(k),
                     ste_model_double_ncc(k), got[2], got[1], got[0]);
          end
        end
      end
    endfunction

    // The engine's records against the model's double path, reference levels on speckle at 20 dB SNR
    task test_accuracy_rtl();
      int motion_a[3] = '{3149, -1997, 6426};
      int motion_l[3] = '{154, -333, 563};
      int strain_ppm[3] = '{-10000, -20000, 5000};
      real sum_a;
      real sum_l;
      real worst_ncc;
      real rms_a;
      real rms_l;
      longint count;
      int apart;
      job_t job;
      job_ctx ctx;
      apart = 0;
      sum_a = 0.0;
      sum_l = 0.0;
      worst_ncc = 0.0;
      count = 0;
      for (int c = 0; c < 3; c++) begin
        job = reference_geometry();
        aligned_frames(job);
        set_stage("make the frames", 1000);
        speckle(job, motion_a[c], motion_l[c], strain_ppm[c], 20);
        mean_offset(job);
        place_result(job);
        ctx = new_job(job);
        submit_ok(ctx);
        wait_jobs(budget(job));
        if (!ctx.done) continue;
        accumulate_accuracy(ctx, sum_a, sum_l, worst_ncc, count, apart);
        $display("%s: case %0d, motion (%.2f, %.2f), strain %.3f, %0d kernels", test_name, c,
                 real'(motion_a[c]) / 256.0, real'(motion_l[c]) / 256.0, real'(strain_ppm[c]) * 1.0e-6, ctx.count);
      end
      check(count > 0, "no record to measure");
      rms_a = (count == 0) ? 0.0 : $sqrt(sum_a / real'(count));
      rms_l = (count == 0) ? 0.0 : $sqrt(sum_l / real'(count));
      $display("%s: %0d records measured, %s", test_name, count,
               (failed == 0) ? "every one equal to the fixed-point model's" : "some differ from the fixed-point model");
      $display("%s: %0d kernels more than half a sample or line, or 2^-10 in NCC, from the double path", test_name,
               apart);
      $display("%s: axial displacement RMS against the double path %.5f sample, target <= %.2f: %s", test_name,
               rms_a, TARGET_RMS, verdict(rms_a <= TARGET_RMS));
      $display("%s: lateral displacement RMS against the double path %.5f line, target <= %.2f: %s", test_name,
               rms_l, TARGET_RMS, verdict(rms_l <= TARGET_RMS));
      $display("%s: peak NCC max error against the double path %.7f, target <= %.7f: %s", test_name, worst_ncc,
               TARGET_NCC_ERROR, verdict(worst_ncc <= TARGET_NCC_ERROR));
    endtask

    // One motion case, chosen by +MOTION, with 2% compression at 20 dB SNR
    task test_tracking_rtl();
      int motion_a[6] = '{40 * 256, -40 * 256, 40 * 256, -40 * 256, 6067, -2867};
      int motion_l[6] = '{3 * 256, -3 * 256, -3 * 256, 3 * 256, 358, -666};
      int strain_ppm;
      int motion;
      int margin_z;
      int margin_x;
      int half_axial;
      int half_lateral;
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
      strain_ppm = -20000;
      strain = real'(strain_ppm) * 1.0e-6;
      tz = real'(motion_a[motion]) / 256.0;
      tx = real'(motion_l[motion]) / 256.0;

      // Grid inside the frame by the largest motion plus half a kernel
      job = reference_geometry();
      z_ref = real'(job.samples) / 2.0;
      half_axial = 0;
      half_lateral = 0;
      for (int n = 0; n < job.levels; n++) begin
        if ((job.ka[n] << job.dlog[n]) / 2 > half_axial) half_axial = (job.ka[n] << job.dlog[n]) / 2;
        if (job.kl[n] / 2 > half_lateral) half_lateral = job.kl[n] / 2;
      end
      margin_z = int'($ceil(40.0 + 0.02 * z_ref)) + half_axial;
      margin_x = 3 + half_lateral;
      job.z0 = margin_z;
      job.nz = 64;
      job.dz = (job.samples - 1 - 2 * margin_z) / (job.nz - 1);
      job.x0 = margin_x;
      job.dx = 2;
      job.nx = (job.lines - 1 - 2 * margin_x) / job.dx + 1;
      $display("%s: frame %0d x %0d, margins %0d samples and %0d lines (largest motion plus half a kernel), full grid of %0d x %0d kernels",
               test_name, job.lines, job.samples, margin_z, margin_x, job.nz, job.nx);

      aligned_frames(job);
      set_stage("make the frames", 1000);
      speckle(job, motion_a[motion], motion_l[motion], strain_ppm, 20);
      mean_offset(job);
      place_result(job);
      ctx = new_job(job);
      submit_ok(ctx);
      wait_jobs(budget(job));
      check(ctx.done, "tracking job did not complete");
      if (!ctx.done) return;

      // Kernels within one sample and one line of the truth, and the mean strain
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
      $display("%s: motion (%.2f, %.2f), strain %.3f, 20 dB SNR, %s", test_name, tz, tx, strain, job_text(job));
      $display("%s: %0d of %0d kernels within one sample, %0d misses, fraction %.4f, target >= %.2f: %s", test_name,
               hits, ctx.count, ctx.count - hits, fraction, TARGET_HIT_FRACTION,
               verdict(fraction >= TARGET_HIT_FRACTION));
      $display("%s: mean strain %.6f over %0d kernels, truth %.6f, error %.4f points, target <= %.1f: %s", test_name,
               mean_strain, strain_count, strain, error_points, TARGET_STRAIN_POINTS,
               verdict((strain_count > 0) && (error_points <= TARGET_STRAIN_POINTS)));
    endtask
