// Peak unit stress tests

    // Peak unit rates, with no near tie, with every comparison a near tie on rows of full groups, and at worst
    localparam real PEAK_CYCLES_PER_LAG = 0.25;
    localparam real PEAK_TIE_CYCLES_PER_LAG = 3.1;
    localparam real PEAK_WORST_CYCLES_PER_LAG = 18.0;

    // Exact comparisons needed to call the near-tie case reached, one per this many legal lags
    localparam int TIE_LAGS_PER_EXACT_RF = 8;
    localparam int TIE_LAGS_PER_EXACT_BMODE = 16;

    // Allowed excess of a job with no near tie over speckle of the same shape and over the unit's rate
    localparam real NO_TIE_SLACK = 0.02;

    // Comparisons the exact path has taken since time zero
    function longint unsigned exact_pairs();
      return tb.u_dut.u_top.u_peak.u_peak_checker.exact_pairs;
    endfunction

    // Cycles of the first group taken and the last peak given by the peak unit while a job is measured
    longint peak_first_cycle;
    longint peak_last_cycle;
    bit peak_watching;

    task watch_peak_unit();
      peak_first_cycle = 0;
      peak_last_cycle = 0;
      while (peak_watching) begin
        @(posedge sys.aclk);
        if ((peak_first_cycle == 0) && (tb.u_dut.u_top.u_peak.u_peak_checker.group_accept === 1'b1)) begin
          peak_first_cycle = sys.cycle;
        end
        if (tb.u_dut.u_top.u_peak.u_peak_checker.peak_pop === 1'b1) peak_last_cycle = sys.cycle;
      end
    endtask

    // Legal lags of the job the model ran last, over every kernel and level, and whether every row holds
    // several full groups
    function longint model_lags(input job_ctx ctx, output bit full_rows);
      int info[16];
      int row;
      longint lags;
      lags = 0;
      full_rows = 1'b1;
      for (int k = 0; k < ctx.count; k++) begin
        for (int level = 0; level < ctx.job.levels; level++) begin
          ste_model_kernel_info(k, level, info);
          if (info[INFO_EMPTY] == 0) begin
            row = info[INFO_A_HI] - info[INFO_A_LO] + 1;
            lags += longint'(row) * longint'(info[INFO_L_HI] - info[INFO_L_LO] + 1);
            if ((row % LANES != 0) || (row < 2 * LANES)) full_rows = 1'b0;
          end
        end
      end
      return lags;
    endfunction

    // Write one sample of a frame
    function void put_sample(input longint unsigned base, input int stride, input int line, input int z,
                             input int value);
      longint unsigned addr;
      longint unsigned word;
      addr = base + longint'(line) * longint'(stride) + longint'(z * SAMPLE_BYTES);
      word = ste_mem_read64(addr);
      if (BMODE) word[7:0] = 8'(value);
      else word[15:0] = 16'(value);
      ste_mem_write64(addr, word);
    endfunction

    // Both frames on 4 KB boundaries at the natural stride, so jobs of one shape fetch alike
    function void tie_frames(inout job_t job);
      longint unsigned span;
      job.stride = job.samples * SAMPLE_BYTES;
      span = longint'(job.stride) * longint'(job.lines);
      job.frame_a = alloc(span, 4096, 0);
      job.frame_b = alloc(span, 4096, 0);
    endfunction

    // One-beat groups with the full search, so the peak unit sets the pace. The kernels sit one lag from
    // either line end, so every row holds 128 lags, eight full groups.
    function job_t tie_job();
      job_t job;
      job = default_job();
      job.samples = 256;
      job.lines = 24;
      job.mean_window = 16;
      tie_frames(job);
      set_level(job, 0, 16, 1, 0, 64, 8);
      set_grid(job, 71, 114, 2, 8, 1, 8);
      return job;
    endfunction

    // Kernels of kl lines with the full search in the middle of 512-sample lines, searching samples 160 to 351
    function job_t bmode_tie_job(input int kl);
      job_t job;
      job = default_job();
      job.samples = 512;
      job.lines = kl + 19;
      job.mean_window = 256;
      tie_frames(job);
      set_level(job, 0, 16, kl, 0, 64, 8);
      set_grid(job, 232, 16, 4, 8 + kl / 2, 1, 4);
      return job;
    endfunction

    // Rows of one group of one lag, the slowest shape when every comparison is a near tie
    function job_t single_lag_tie_job();
      job_t job;
      if (BMODE) begin
        job = bmode_tie_job(1);
        set_level(job, 0, 16, 1, 0, 0, 8);
        set_grid(job, 176, 24, 8, 8, 1, 4);
      end else begin
        job = tie_job();
        set_level(job, 0, 16, 1, 0, 0, 8);
        set_grid(job, 40, 24, 8, 8, 1, 8);
      end
      return job;
    endfunction

    // Kernels of 128 samples whose samples meet only zeros of frame B at every lag
    function job_t orthogonal_job();
      job_t job;
      job = default_job();
      job.samples = 512;
      job.lines = 8;
      job.mean_window = 16;
      tie_frames(job);
      set_level(job, 0, 128, 1, 0, 16, 2);
      set_grid(job, 64, 128, 4, 2, 1, 4);
      return job;
    endfunction

    // Last job measured
    job_ctx measured;
    longint measured_lags;
    longint measured_cycles;
    longint unsigned measured_exact;
    bit measured_full_rows;
    longint measured_peak_cycles;

    // Run one job alone and measure its cycles per legal lag and its exact comparisons. The rate is judged over
    // the peak unit's own span, from the first group it takes to the last peak it gives, so the first fill
    // and the record writes of the job do not count against it.
    task measure_job(input job_t job, input string name);
      longint unsigned exact_first;
      longint allowance;
      real job_rate;
      real rate;
      exact_first = exact_pairs();
      peak_watching = 1'b1;
      fork
        watch_peak_unit();
      join_none
      measured = new_job(job);
      submit_ok(measured);
      measured_lags = model_lags(measured, measured_full_rows);
      allowance = budget(job) + longint'(2.0 * PEAK_WORST_CYCLES_PER_LAG * real'(measured_lags));
      wait_jobs(allowance);
      peak_watching = 1'b0;
      wait_cycles(1);
      measured_exact = exact_pairs() - exact_first;
      measured_cycles = longint'(counter_job);
      measured_peak_cycles = (peak_first_cycle == 0) ? 0 : peak_last_cycle - peak_first_cycle + 1;
      job_rate = (measured_lags == 0) ? 0.0 : real'(measured_cycles) / real'(measured_lags);
      rate = (measured_lags == 0) ? 0.0 : real'(measured_peak_cycles) / real'(measured_lags);
      $display("%s: %s: %0d legal lags%s, JOB_CYCLES %0d (%.3f per lag), peak unit span %0d cycles (%.3f per lag), %0d exact comparisons (%.3f per lag)",
               test_name, name, measured_lags, measured_full_rows ? " in rows of full groups" : "", measured_cycles,
               job_rate, measured_peak_cycles, rate, measured_exact,
               (measured_lags == 0) ? 0.0 : real'(measured_exact) / real'(measured_lags));
      check(measured.done, $sformatf("%s: job did not complete", name));
      check(measured_lags > 0, $sformatf("%s: no legal lag", name));
      check(measured_peak_cycles > 0, $sformatf("%s: the peak unit took no group", name));
      check(rate <= PEAK_WORST_CYCLES_PER_LAG,
            $sformatf("%s: %.3f cycles per lag, worse than the worst case of %.1f", name, rate, PEAK_WORST_CYCLES_PER_LAG));
      if (measured_full_rows) begin
        check(rate <= PEAK_TIE_CYCLES_PER_LAG,
              $sformatf("%s: %.3f cycles per lag on rows of full groups, worse than %.1f", name, rate,
                        PEAK_TIE_CYCLES_PER_LAG));
      end
    endtask

    // Frames at a high level with 0 to 2 LSB of noise in either or both
    function void rf_level_frames(input job_t job, input bit noise_a, input bit noise_b);
      for (int x = 0; x < job.lines; x++) begin
        for (int z = 0; z < job.samples; z++) begin
          put_sample(job.frame_a, job.stride, x, z, 30000 + (noise_a ? int'($urandom_range(0, 2)) : 0));
          put_sample(job.frame_b, job.stride, x, z, 30000 + (noise_b ? int'($urandom_range(0, 2)) : 0));
        end
      end
    endfunction

    // Envelope alternating between 0 and 255, so every lag of one parity scores alike after the mean removal
    function void alternating_line(input longint unsigned base, input job_t job, input int line);
      for (int z = 0; z < job.samples; z++) put_sample(base, job.stride, line, z, (z % 2 == 0) ? 0 : 255);
    endfunction

    // Nudge half the reference samples one step towards the middle, frame B left alternating
    function void bmode_equal_frames(input job_t job);
      for (int x = 0; x < job.lines; x++) begin
        alternating_line(job.frame_a, job, x);
        alternating_line(job.frame_b, job, x);
        for (int z = 0; z < job.samples; z++) begin
          if ($urandom_range(0, 1) == 0) put_sample(job.frame_a, job.stride, x, z, (z % 2 == 0) ? 1 : 254);
        end
      end
    endfunction

    // Lower a 255 and raise the 0 after it by two, both outside every search window. Through the 256-sample
    // mean the pair leaves one sample of +1 at 127 samples before it and one of -1 at 129 samples after it.
    function void nudge_pair(input longint unsigned base, input job_t job, input int line, input int first,
                             input int last);
      int position;
      position = 2 * int'($urandom_range(first / 2, (last - 1) / 2)) + 1;
      put_sample(base, job.stride, line, position, 253);
      put_sample(base, job.stride, line, position + 1, 2);
    endfunction

    // Nudge pairs on each side of the searched samples 160 to 351, one in each equal share of samples 33 to
    // 156 and 353 to 476. Each leaves single samples one unit off the alternation's 16,320 inside the windows,
    // so C and E change from lag to lag while the scores of one parity stay within a few units of each other.
    function void bmode_near_frames(input job_t job, input int pairs, input bit nudge_a);
      int share;
      share = 124 / pairs;
      for (int x = 0; x < job.lines; x++) begin
        alternating_line(job.frame_a, job, x);
        alternating_line(job.frame_b, job, x);
        for (int i = 0; i < pairs; i++) begin
          nudge_pair(job.frame_b, job, x, 33 + i * share, 33 + (i + 1) * share - 2);
          nudge_pair(job.frame_b, job, x, 353 + i * share, 353 + (i + 1) * share - 2);
          if (nudge_a && (i % 2 == 0)) begin
            nudge_pair(job.frame_a, job, x, 33 + i * share, 33 + (i + 1) * share - 2);
            nudge_pair(job.frame_a, job, x, 353 + i * share, 353 + (i + 1) * share - 2);
          end
        end
      end
    endfunction

    // A zero reference frame against speckle
    function void zero_reference_frames(input job_t job);
      void'(ste_mem_fill_pattern(PATTERN_RANDOM, int'($urandom), BMODE, job.frame_b, job.stride, job.samples,
                                 job.lines, 0, 0, 0));
      void'(ste_mem_fill_pattern(PATTERN_CONSTANT, 0, BMODE, job.frame_a, job.stride, job.samples, job.lines,
                                 BMODE ? 77 : 0, 0, 0));
    endfunction

    // Texture of frame A in the first quarter of each 128-sample period, of frame B well past it
    function void orthogonal_frames(input job_t job);
      int offset;
      int spread;
      int flat_a;
      int flat_b;
      spread = BMODE ? job.mean_window / 2 : 0;
      flat_a = BMODE ? 90 : 0;
      flat_b = BMODE ? 140 : 0;
      for (int x = 0; x < job.lines; x++) begin
        for (int z = 0; z < job.samples; z++) begin
          offset = z % 128;

          // The mean window spreads a textured sample over its neighbours in the bmode build
          if ((offset >= spread) && (offset < 32 - spread)) begin
            put_sample(job.frame_a, job.stride, x, z, BMODE ? int'($urandom_range(0, 255)) :
                       int'($urandom_range(0, 40000)) - 20000);
          end else begin
            put_sample(job.frame_a, job.stride, x, z, flat_a);
          end
          if ((offset >= 48 + spread) && (offset < 112 - spread)) begin
            put_sample(job.frame_b, job.stride, x, z, BMODE ? int'($urandom_range(0, 255)) :
                       int'($urandom_range(0, 40000)) - 20000);
          end else begin
            put_sample(job.frame_b, job.stride, x, z, flat_b);
          end
        end
      end
    endfunction

    // Near ties on nearly every comparison, then zero scores that the rounded path settles alone
    task test_near_ties();
      job_t job;
      longint baseline_cycles;
      int lags_per_exact;
      int zero_ncc;
      string name;

      mem.fixed_traffic(8, 4);
      $display("%s: peak unit rate %.2f cycles per lag with no near tie; when every comparison is one, at most %.1f on rows of full groups and %.1f at worst",
               test_name, PEAK_CYCLES_PER_LAG, PEAK_TIE_CYCLES_PER_LAG, PEAK_WORST_CYCLES_PER_LAG);
      lags_per_exact = BMODE ? TIE_LAGS_PER_EXACT_BMODE : TIE_LAGS_PER_EXACT_RF;

      // Speckle of the same shape, for the rate with few or no near ties
      set_stage("speckle of the one-beat shape", 0);
      job = tie_job();
      speckle(job, 600, 0, 0, 30);
      place_result(job);
      measure_job(job, "speckle, one-beat groups");
      baseline_cycles = measured_cycles;

      // Equal scores with inexact products, settled by whichever path the unit takes
      set_stage("equal scores", 0);
      job = tie_job();
      if (BMODE) begin
        bmode_equal_frames(job);
        name = "alternating envelope, half the reference samples nudged, equal scores at every even lag";
      end else begin
        rf_level_frames(job, 1'b1, 1'b0);
        name = "level 30000, noise of 0 to 2 LSB in frame A only, equal scores at every lag";
      end
      place_result(job);
      measure_job(job, name);

      // Near ties from noise or nudges that change only the last bits of the scores
      for (int variant = 0; variant < (BMODE ? 3 : 2); variant++) begin
        set_stage($sformatf("near ties, variant %0d", variant), 0);
        if (BMODE) begin
          job = bmode_tie_job((variant < 2) ? 8 : 1);
          bmode_near_frames(job, (variant < 2) ? 2 : 8, variant == 1);
          case (variant)
            0: name = "alternating envelope, M = 256, 8-line kernels, 2 nudge pairs a side in frame B";
            1: name = "alternating envelope, M = 256, 8-line kernels, 2 nudge pairs a side in frame B and 1 in frame A";
            default: name = "alternating envelope, M = 256, one-line kernels, 8 nudge pairs a side in frame B";
          endcase
        end else begin
          job = tie_job();
          rf_level_frames(job, variant == 1, 1'b1);
          name = (variant == 0) ? "level 30000, noise of 0 to 2 LSB in frame B only" :
              "level 30000, noise of 0 to 2 LSB in both frames";
        end
        place_result(job);
        measure_job(job, name);
        near_tie_reached(name, lags_per_exact);
      end

      // The worst case, one lag a row
      set_stage("near ties, one lag a row", 0);
      job = single_lag_tie_job();
      if (BMODE) begin
        bmode_near_frames(job, 8, 1'b0);
        name = "alternating envelope, M = 256, one lag a row, 8 nudge pairs a side in frame B";
      end else begin
        rf_level_frames(job, 1'b1, 1'b1);
        name = "level 30000, one lag a row, noise of 0 to 2 LSB in both frames";
      end
      place_result(job);
      measure_job(job, name);
      near_tie_reached(name, lags_per_exact);

      // Zero-energy kernels
      set_stage("zero-energy kernels", 0);
      job = tie_job();
      zero_reference_frames(job);
      place_result(job);
      name = "zero-energy kernels (Ek = 0) against speckle";
      measure_job(job, name);
      check(measured.n_zero == measured.count, $sformatf("%s: %0d of %0d kernels have Ek = 0", name, measured.n_zero,
                                                         measured.count));
      no_tie_checks(name, baseline_cycles);

      // Lags with C = 0 against textured windows, with speckle of the same shape first
      set_stage("speckle of the orthogonal shape", 0);
      job = orthogonal_job();
      speckle(job, 600, 0, 0, 30);
      place_result(job);
      measure_job(job, "speckle, orthogonal shape");
      baseline_cycles = measured_cycles;
      set_stage("lags with C = 0", 0);
      job = orthogonal_job();
      orthogonal_frames(job);
      place_result(job);
      name = "every lag C = 0 with E > 0 and Ek > 0";
      measure_job(job, name);

      // Every kernel peaks at its first lag with NCC 0 and energy in its kernel
      zero_ncc = 0;
      for (int k = 0; k < measured.count; k++) begin
        zero_ncc += (rec_ncc(measured.expected[k]) == 0) && !measured.expected[k][2];
      end
      check((zero_ncc == measured.count) && (measured.n_tie_corner == measured.n_searched),
            $sformatf("%s: %0d of %0d kernels with NCC 0 and Ek > 0, %0d of %0d peaks at the first lag", name, zero_ncc,
                      measured.count, measured.n_tie_corner, measured.n_searched));
      no_tie_checks(name, baseline_cycles);
    endtask

    // The last job took enough exact comparisons
    function void near_tie_reached(input string name, input int lags_per_exact);
      if (measured_exact * longint'(lags_per_exact) >= measured_lags) $display("  case reached: near ties, %s", name);
      check(measured_exact * longint'(lags_per_exact) >= measured_lags,
            $sformatf("%s: near-tie case not reached, %0d exact comparisons over %0d legal lags, at least one per %0d expected",
                      name, measured_exact, measured_lags, lags_per_exact));
    endfunction

    // A job with no near tie takes no exact comparison, runs as fast as speckle of its shape and, on rows of full
    // groups, keeps the unit's rate of 4 lags a cycle
    function void no_tie_checks(input string name, input longint baseline_cycles);
      real limit;
      check(measured_exact == 0, $sformatf("%s: %0d exact comparisons, none expected", name, measured_exact));
      check(real'(measured_cycles) <= real'(baseline_cycles) * (1.0 + NO_TIE_SLACK),
            $sformatf("%s: %0d cycles, speckle of the same shape took %0d", name, measured_cycles, baseline_cycles));
      if (measured_full_rows) begin
        limit = PEAK_CYCLES_PER_LAG * real'(measured_lags) * (1.0 + NO_TIE_SLACK);
        check(real'(measured_peak_cycles) <= limit,
              $sformatf("%s: peak unit span %0d cycles, at 4 lags a cycle it would be at most %.0f", name,
                        measured_peak_cycles, limit));
      end
    endfunction

    // Run a test of this file by name
    task run_peak_test(output bit found);
      found = 1'b1;
      case (test_name)
        "near_ties": test_near_ties();
        default: found = 1'b0;
      endcase
    endtask
