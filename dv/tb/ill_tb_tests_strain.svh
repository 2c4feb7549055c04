// Strain window tests

    // Mean unmasked strain of a job's records, in strain units
    function void strain_mean(input job_ctx ctx, output real mean, output int count);
      longint unsigned got;
      real sum;
      sum = 0.0;
      count = 0;
      for (int k = 0; k < ctx.count; k++) begin
        got = ste_mem_read64(ctx.job.result + 8 * longint'(k));
        if (!got[0]) begin
          sum += real'(rec_strain(got)) / 4096.0;
          count++;
        end
      end
      mean = (count == 0) ? 0.0 : sum / real'(count);
    endfunction

    // Every window W from 3 to 31 over uniform 2% compression, zero bands and a saturating slope
    task test_strain_windows();
      // Column lengths, including 1, 2 and columns shorter than W
      int lengths[12] = '{1, 2, 3, 4, 8, 13, 24, 40, 6, 17, 33, 10};
      int strain_ppm;
      int band_first;
      int band_count;
      int count;
      int pooled_count;
      int saturated;
      bit all_masked;
      real truth;
      real mean;
      real pooled_sum;
      real error_points;
      string band;
      longint unsigned record;
      job_t job;
      job_ctx ctx;
      job_ctx batch[$];
      string bands[$];

      strain_ppm = -20000;
      truth = real'(strain_ppm) * 1.0e-6;

      // Build and submit one job per window
      for (int window = 3; window <= 31; window++) begin
        int margin;
        int search;
        job = default_job();
        job.nz = lengths[(window - 3) % 12];

        // Space kernels one footprint apart so a zero band holds whole footprints only
        job.dz = 32;
        // Spread short columns further, since a slope over a few kernels needs a long span to be precise
        if (job.nz < 16) job.dz = 64;
        if (job.nz < 8) job.dz = 160;
        search = ((job.nz - 1) * job.dz + 41) / 100 + 4;
        margin = 20 + search;
        job.samples = (job.nz - 1) * job.dz + 2 * margin + 1;
        job.lines = 10;
        set_level(job, 0, 32, 3, 0, search, 1);
        set_grid(job, margin, job.dz, job.nz, 2, 2, 3);
        job.window = window;
        job.threshold = (window % 2 == 0) ? 16384 : 9830;
        place_frames(job, 16 * $urandom_range(0, 2), 0);
        speckle(job, 0, 0, strain_ppm, 30);

        // Zero the footprints of two kernels of frame A in the middle, at the top or at the bottom of longer columns
        band = "none";
        if (job.nz >= 8) begin
          band_count = job.dz + job.ka[0];
          case (window % 3)
            0: begin
              band_first = job.z0 + (job.nz / 2 - 1) * job.dz - job.ka[0] / 2;
              band = "middle";
            end
            1: begin
              band_first = 0;
              band_count = job.z0 + job.dz + job.ka[0] / 2;
              band = "top";
            end
            default: begin
              band_first = job.z0 + (job.nz - 2) * job.dz - job.ka[0] / 2;
              band_count = job.samples - band_first;
              band = "bottom";
            end
          endcase
          job.threshold = 16384;
          void'(ste_mem_fill_pattern(PATTERN_ZERO_SAMPLES, 0, BMODE, job.frame_a, job.stride, job.samples,
                                     job.lines, 0, band_first, band_count));
          band = $sformatf("%s, samples %0d to %0d", band, band_first, band_first + band_count - 1);
        end
        place_result(job);
        $display("[%0d] %s: W %0d, %0d kernels per column, threshold %0d, zero band %s", sys.cycle, test_name,
                 window, job.nz, job.threshold, band);
        ctx = new_job(job);
        submit_ok(ctx);
        batch.push_back(ctx);
        bands.push_back(band);
      end

      // Saturate the slope with a strong compression over closely spaced kernels
      job = default_job();
      job.samples = 128;
      job.lines = 8;
      set_level(job, 0, 16, 3, 0, 12, 1);
      set_grid(job, 30, 2, 35, 2, 2, 3);
      job.window = 3;
      job.threshold = 0;
      place_frames(job, 0, 0);
      speckle(job, 0, 0, -300000, 30);
      place_result(job);
      $display("[%0d] %s: W 3, 30%% compression over kernels 2 samples apart", sys.cycle, test_name);
      ctx = new_job(job);
      submit_ok(ctx);
      batch.push_back(ctx);
      wait_all(batch);
      check(active.size() == 0, "jobs left in the queue");

      // Compare the mean unmasked strain of each compression job with the truth
      pooled_sum = 0.0;
      pooled_count = 0;
      for (int i = 0; i < batch.size() - 1; i++) begin
        ctx = batch[i];
        check(ctx.done, $sformatf("tag %0d did not complete", ctx.job.tag));
        if (!ctx.done) continue;
        strain_mean(ctx, mean, count);
        if (ctx.job.nz < 3) begin
          // Fewer than three kernels in a column leave every strain masked
          all_masked = (count == 0);
          $display("%s: W %0d, %0d kernels per column: %0d of %0d strains unmasked, expected none", test_name,
                   ctx.job.window, ctx.job.nz, count, ctx.count);
          check(all_masked, $sformatf("tag %0d: %0d strains unmasked in columns of %0d kernels", ctx.job.tag, count,
                                      ctx.job.nz));
          continue;
        end
        error_points = 100.0 * ((mean > truth) ? mean - truth : truth - mean);
        $display("%s: W %0d, %0d kernels per column, band %s: mean strain %.5f over %0d of %0d kernels, truth %.5f, error %.4f points",
                 test_name, ctx.job.window, ctx.job.nz, bands[i], mean, count, ctx.count, truth, error_points);
        check(count > 0, $sformatf("tag %0d: every strain masked, no mean to compare", ctx.job.tag));
        check(error_points <= TARGET_STRAIN_POINTS, $sformatf("tag %0d: mean strain %.5f, truth %.5f, error %.4f points above %.1f",
                                                              ctx.job.tag, mean, truth, error_points,
                                                              TARGET_STRAIN_POINTS));
        if (bands[i] != "none") check(ctx.n_masked > 0, $sformatf("case not reached: tag %0d masks no strain", ctx.job.tag));
        pooled_sum += mean * real'(count);
        pooled_count += count;
      end
      mean = (pooled_count == 0) ? 0.0 : pooled_sum / real'(pooled_count);
      error_points = 100.0 * ((mean > truth) ? mean - truth : truth - mean);
      $display("%s: mean strain %.5f over %0d kernels of all windows, truth %.5f, error %.4f points", test_name, mean,
               pooled_count, truth, error_points);

      // Count saturated strains the model expects in the last job
      ctx = batch[batch.size()-1];
      saturated = 0;
      for (int k = 0; k < ctx.count; k++) begin
        record = ctx.expected[k];
        if (!record[0] && ((rec_strain(record) == -1024) || (rec_strain(record) == 1023))) saturated++;
      end
      strain_mean(ctx, mean, count);
      $display("%s: 30%% compression: %0d of %0d strains saturated in the model's records, mean %.4f over %0d kernels",
               test_name, saturated, ctx.count, mean, count);
      check(ctx.done, $sformatf("tag %0d did not complete", ctx.job.tag));
      check(saturated > 0, "case not reached: no strain saturated at -1024 or +1023");
    endtask
