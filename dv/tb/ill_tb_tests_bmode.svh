// bmode mean window tests

    localparam int TILE_KERNELS = 32;
    localparam int SEARCH_WORDS = 1024;
    localparam int REFERENCE_WORDS = 512;
    localparam int WORD_SAMPLES = 16;

    // Words of one line of a fetch from sample first to sample last
    function int span_words(input int first, input int last);
      // Offset by a whole number of words so the division floors below zero
      return (last + 4096) / WORD_SAMPLES - (first + 4096) / WORD_SAMPLES + 1;
    endfunction

    // Search rectangle of a D = 1 kernel centred at z, with the fetch widened by extra samples on each side
    function int kernel_search_words(input job_t job, input int level, input int z, input int extra);
      int first;
      first = z - job.ka[level] / 2;
      return span_words(first - job.sa[level] - extra, first + job.ka[level] - 1 + job.sa[level] + extra) *
          (job.kl[level] + 2 * job.sl[level]);
    endfunction

    // Level centre of a full-rate sample
    function int level_centre(input job_t job, input int z, input int d);
      int centre;
      int level_samples;
      level_samples = (job.samples + (1 << d) - 1) >> d;
      centre = (z + ((1 << d) >> 1)) >> d;
      return (centre < level_samples - 1) ? centre : level_samples - 1;
    endfunction

    // Clipped footprint of kernel iz of a one-level job, in level samples
    function int footprint_first(input job_t job, input int iz);
      int first;
      first = level_centre(job, job.z0 + iz * job.dz, job.dlog[0]) - job.ka[0] / 2;
      return (first < 0) ? 0 : first;
    endfunction

    function int footprint_last(input job_t job, input int iz);
      int last;
      int level_samples;
      level_samples = (job.samples + (1 << job.dlog[0]) - 1) >> job.dlog[0];
      last = level_centre(job, job.z0 + iz * job.dz, job.dlog[0]) - job.ka[0] / 2 + job.ka[0] - 1;
      return (last > level_samples - 1) ? level_samples - 1 : last;
    endfunction

    // Search footprint of kernel iz over its legal axial lags, centred at zero
    function int search_first(input job_t job, input int iz);
      int first;
      first = footprint_first(job, iz) - job.sa[0];
      return (first < 0) ? 0 : first;
    endfunction

    function int search_last(input job_t job, input int iz);
      int last;
      int level_samples;
      level_samples = (job.samples + (1 << job.dlog[0]) - 1) >> job.dlog[0];
      last = footprint_last(job, iz) + job.sa[0];
      return (last > level_samples - 1) ? level_samples - 1 : last;
    endfunction

    // Lines of a rectangle of one column around line x, clipped to the frame
    function int clipped_lines(input job_t job, input int x, input int reach);
      int first;
      int last;
      first = x - job.kl[0] / 2 - reach;
      last = x - job.kl[0] / 2 + job.kl[0] - 1 + reach;
      if (first < 0) first = 0;
      if (last > job.lines - 1) last = job.lines - 1;
      return last - first + 1;
    endfunction

    // Fewest tiles that hold the first column of a one-level job, and the kernel that opens the second
    function int fewest_tiles(input job_t job, output int first_split);
      int tiles;
      int start;
      int search_lines;
      int reference_lines;
      search_lines = clipped_lines(job, job.x0, job.sl[0]);
      reference_lines = clipped_lines(job, job.x0, 0);
      tiles = 1;
      start = 0;
      first_split = job.nz;
      for (int iz = 1; iz < job.nz; iz++) begin
        // Open a new tile when the kernel count or either rectangle would overflow
        if ((iz - start >= TILE_KERNELS) ||
            (span_words(search_first(job, start), search_last(job, iz)) * search_lines > SEARCH_WORDS) ||
            (span_words(footprint_first(job, start), footprint_last(job, iz)) * reference_lines > REFERENCE_WORDS)) begin
          if (tiles == 1) first_split = iz;
          tiles++;
          start = iz;
        end
      end
      return tiles;
    endfunction

    // Note the mean window cases a job reaches
    function void mean_cases(input job_t job);
      int finest;
      int half;
      int tiles;
      int reach;
      half = job.mean_window / 2;
      finest = job.levels - 1;
      $display("%s: M %0d, N %0d, L %0d, grid %0d x %0d, levels %0d", test_name, job.mean_window, job.samples,
               job.lines, job.nz, job.nx, job.levels);
      if (job.samples < job.mean_window) begin
        $display("  case reached: line of %0d samples shorter than M = %0d, every mean window runs past a line end",
                 job.samples, job.mean_window);
      end else if (job.samples < job.mean_window + job.mean_window / 2) begin
        $display("  case reached: line of %0d samples shorter than 3M/2 = %0d, most mean windows run past a line end",
                 job.samples, job.mean_window + half);
      end
      reach = (job.ka[finest] / 2 + job.sa[finest]) << job.dlog[finest];
      if ((job.z0 - reach < half) || (job.z0 + (job.nz - 1) * job.dz + reach > job.samples - half)) begin
        $display("  case reached: searches within M/2 = %0d of a line end, where the ends are repeated", half);
      end
      for (int n = 0; n < job.levels; n++) begin
        if (job.dlog[n] != 0) $display("  case reached: level %0d decimated by D = %0d after the mean removal", n,
                                       1 << job.dlog[n]);
      end
      if (job.levels == 1) begin
        int first_split;
        tiles = fewest_tiles(job, first_split);
        if (tiles > 1) begin
          $display("  case reached: columns of %0d kernels split into at least %0d tiles at D = %0d; the first split falls before kernel %0d, whose search starts at level sample %0d while that of kernel %0d ends at %0d, and mean windows reach %0d samples past each fetch",
                   job.nz, tiles, 1 << job.dlog[0], first_split, search_first(job, first_split), first_split - 1,
                   search_last(job, first_split - 1), half);
        end
      end
    endfunction

    // A speckle job of one level with its own mean window
    function job_t mean_job(input int samples, input int lines, input int mean_window, input int ka, input int kl,
                            input int dlog, input int sa, input int sl);
      job_t job;
      job = speckle_job(samples, lines, 300 << dlog, 128);
      job.mean_window = mean_window;
      set_level(job, 0, ka, kl, dlog, sa, sl);
      return job;
    endfunction

    task run_mean_jobs(input job_t jobs[$]);
      foreach (jobs[i]) mean_cases(jobs[i]);
      run_jobs(jobs);
    endtask

    // The largest kernel and search at D = 1 with the widest mean, which the search limit admits only unwidened
    task test_mean_window_largest();
      job_t job;
      int words;
      int widened;
      job = mean_job(1024, 32, 256, `ILL_MAX_KA, `ILL_MAX_KL, 0, `ILL_MAX_SA, `ILL_MAX_SL);
      set_grid(job, 384, 128, 3, 15, 1, 2);
      place_result(job);
      words = kernel_search_words(job, 0, 512, 0);
      widened = kernel_search_words(job, 0, 512, job.mean_window / 2);
      $display("%s: kernel at sample 512: search rectangle of %0d words, %0d words if widened by M/2 = %0d on each side, limit %0d",
               test_name, words, widened, job.mean_window / 2, SEARCH_WORDS);
      check((words <= SEARCH_WORDS) && (widened > SEARCH_WORDS),
            "largest kernel: the shape does not separate a widened fetch from a plain one");
      if ((words <= SEARCH_WORDS) && (widened > SEARCH_WORDS)) begin
        $display("  case reached: largest kernel and search at D = 1 with M = 256, plannable only without the widening");
      end
      mean_cases(job);
      run_job(job);
    endtask

    // Columns longer than one tile, so the samples around each split are fetched by two tiles
    task test_mean_window_tiles();
      job_t jobs[$];
      job_t job;
      int windows[3] = '{256, 16, 128};
      for (int i = 0; i < 3; i++) begin
        job = mean_job(512, 14, windows[i], 32, 3, 0, 16, 2);
        set_grid(job, 40, 10, 44, 3 + i, 3, 3);
        place_result(job);
        jobs.push_back(job);
      end

      // A column of 48 kernels at D = 2
      job = mean_job(2048, 20, 256, 48, 5, 1, 24, 3);
      set_grid(job, 160, 36, 48, 6, 4, 2);
      place_result(job);
      jobs.push_back(job);
      run_mean_jobs(jobs);
    endtask

    // Lines shorter than the mean window
    task test_mean_window_short_lines();
      job_t jobs[$];
      job_t job;
      int samples[5] = '{40, 40, 8, 100, 130};
      int windows[5] = '{128, 256, 256, 128, 256};
      for (int i = 0; i < 5; i++) begin
        job = mean_job(samples[i], 10, windows[i], (samples[i] < 16) ? 8 : 16, 3, 0, (samples[i] < 16) ? 2 : 8, 2);
        spread_grid(job, (samples[i] < 16) ? 2 : 6, 4, 0, 1);
        place_result(job);
        jobs.push_back(job);
      end
      run_mean_jobs(jobs);
    endtask

    // Every legal M, the ends of the range first, over kernels that reach both line ends
    task test_mean_window_range();
      job_t jobs[$];
      job_t job;
      int windows[5] = '{16, 256, 32, 64, 128};
      for (int i = 0; i < 5; i++) begin
        job = mean_job(600, 16, windows[i], 32, 5, 0, 24, 3);
        spread_grid(job, 12, 4, 0, 1);
        place_result(job);
        jobs.push_back(job);
      end
      run_mean_jobs(jobs);
    endtask

    // Decimation by 8 after the mean removal, alone and under a finer level
    task test_mean_window_decimation();
      job_t jobs[$];
      job_t job;
      job = mean_job(2048, 12, 256, 24, 3, 3, 10, 1);
      inner_grid(job, 10, 4);
      place_result(job);
      jobs.push_back(job);
      job = mean_job(2048, 12, 16, 24, 3, 3, 10, 1);
      spread_grid(job, 10, 4, 0, 1);
      place_result(job);
      jobs.push_back(job);
      job = mean_job(1024, 16, 64, 16, 5, 3, 12, 3);
      job.levels = 2;
      set_level(job, 1, 48, 5, 0, 6, 1);
      spread_grid(job, 16, 6, 40, 3);
      place_result(job);
      jobs.push_back(job);
      run_mean_jobs(jobs);
    endtask

    // The mean window's entry rule, after every other rule
    task test_mean_window_entry();
      job_t base;
      job_t job;
      job_ctx ctx;
      logic [31:0] data;
      int illegal[5] = '{0, 8, 24, 512, 511};
      int legal[5] = '{16, 32, 64, 128, 256};
      int code;

      base = speckle_job(96, 6, 256, 0);
      set_grid(base, 10, 20, 4, 1, 2, 3);
      set_stage("mean window entry rule", 400000);
      reg_write(`ILL_REG_IRQ_ENABLE, 0);

      // The field holds nine bits, so 512 is staged as 0
      reg_write(`ILL_REG_BMODE_MEAN, 32'h0000_0200);
      reg_expect(`ILL_REG_BMODE_MEAN, 32'h0000_01FF, 32'h0, "BMODE_MEAN after writing 512");
      reg_write(`ILL_REG_BMODE_MEAN, 32'hFFFF_FFFF);
      reg_expect(`ILL_REG_BMODE_MEAN, 32'h0000_01FF, 32'h1FF, "BMODE_MEAN after writing ones");

      // Illegal windows, rejected only by the bmode build
      foreach (illegal[i]) begin
        job = base;
        job.tag = next_tag++;
        job.mean_window = illegal[i];
        code = BMODE ? `ILL_ENTRY_MEAN_WINDOW : 0;
        $display("[%0d] %s: M = %0d, expected code %0d", sys.cycle, test_name, illegal[i], code);
        place_result(job);
        ctx = new_job(job);
        submit(ctx, code);
        if (code == 0) begin
          wait_jobs(budget(job));
          continue;
        end
        reg_read(`ILL_REG_IRQ_STATUS, data);
        check(data[2] == 1'b1, $sformatf("reject cause not set by M = %0d", illegal[i]));
        reg_write(`ILL_REG_IRQ_STATUS, 32'h4);
        reg_read(`ILL_REG_STATUS, data);
        check(data[7:4] == 0, $sformatf("M = %0d queued %0d jobs", illegal[i], data[7:4]));
      end

      // An earlier rule is reported first
      job = base;
      job.tag = next_tag++;
      job.mean_window = 24;
      job.window = 2;
      $display("[%0d] %s: M = 24 with W = 2, expected code %0d", sys.cycle, test_name, `ILL_ENTRY_STRAIN);
      ctx = new_job(job);
      submit(ctx, `ILL_ENTRY_STRAIN);
      reg_write(`ILL_REG_IRQ_STATUS, 32'h4);

      // Legal windows run to completion
      reg_write(`ILL_REG_IRQ_ENABLE, IRQ_DONE_ABORT);
      foreach (legal[i]) begin
        job = base;
        job.tag = next_tag++;
        job.mean_window = legal[i];
        $display("[%0d] %s: M = %0d, expected code 0", sys.cycle, test_name, legal[i]);
        place_result(job);
        ctx = new_job(job);
        submit(ctx, 0);
        wait_jobs(budget(job));
      end
    endtask

    // VERSION reads release 1.0 and ignores writes
    task test_version();
      reg_expect(`ILL_REG_VERSION, 32'hFFFF_FFFF, 32'h0000_0100, "VERSION");
      reg_write(`ILL_REG_VERSION, 32'hFFFF_FFFF);
      reg_expect(`ILL_REG_VERSION, 32'hFFFF_FFFF, 32'h0000_0100, "VERSION after writing ones");
      reg_write(`ILL_REG_VERSION, 32'h0);
      reg_expect(`ILL_REG_VERSION, 32'hFFFF_FFFF, 32'h0000_0100, "VERSION after writing zero");
      reg_expect(`ILL_REG_ID, 32'hFFFF_FFFF, `ILL_ID_VALUE, "ID beside VERSION");
      reg_expect(`ILL_REG_JOB_CYCLES, 32'hFFFF_FFFF, 0, "JOB_CYCLES beside VERSION");
    endtask

    // Run a test of this file by name
    task run_bmode_test(output bit found);
      found = 1'b1;
      case (test_name)
        "mean_window_largest": test_mean_window_largest();
        "mean_window_tiles": test_mean_window_tiles();
        "mean_window_short_lines": test_mean_window_short_lines();
        "mean_window_range": test_mean_window_range();
        "mean_window_decimation": test_mean_window_decimation();
        "mean_window_entry": test_mean_window_entry();
        "version": test_version();
        default: found = 1'b0;
      endcase
    endtask
