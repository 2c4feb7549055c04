    // Geometry limit tests

    // Cases the geometry tests count over the model's kernels
    localparam int GEOM_CASES = 20;
    localparam int CASE_FOOTPRINT_TOP = 0;
    localparam int CASE_FOOTPRINT_BOTTOM = 1;
    localparam int CASE_FOOTPRINT_LEFT = 2;
    localparam int CASE_FOOTPRINT_RIGHT = 3;
    localparam int CASE_SEARCH_TOP = 4;
    localparam int CASE_SEARCH_BOTTOM = 5;
    localparam int CASE_SEARCH_LEFT = 6;
    localparam int CASE_SEARCH_RIGHT = 7;
    localparam int CASE_CENTRE_CLAMPED = 8;
    localparam int CASE_ONE_SAMPLE_LEVEL = 9;
    localparam int CASE_WHOLE_LINE = 10;
    localparam int CASE_WHOLE_FRAME = 11;
    localparam int CASE_FINER_CENTRE = 12;
    localparam int CASE_COARSER_CENTRE = 13;
    localparam int CASE_EQUAL_CENTRE = 14;
    localparam int CASE_EMPTY = 15;
    localparam int CASE_TIE_FINER_NEGATIVE = 16;
    localparam int CASE_TIE_COARSER_NEGATIVE = 17;
    localparam int CASE_TIE_EQUAL_NEGATIVE = 18;
    localparam int CASE_TIE_LATERAL_NEGATIVE = 19;

    int geom_count[GEOM_CASES];

    function string geom_case_name(input int index);
      case (index)
        CASE_FOOTPRINT_TOP: return "footprint starts at level sample 0";
        CASE_FOOTPRINT_BOTTOM: return "footprint ends at the last level sample";
        CASE_FOOTPRINT_LEFT: return "footprint starts at line 0";
        CASE_FOOTPRINT_RIGHT: return "footprint ends at line L - 1";
        CASE_SEARCH_TOP: return "a_lo = -Sa reaches level sample 0 exactly";
        CASE_SEARCH_BOTTOM: return "a_hi = Sa reaches the last level sample exactly";
        CASE_SEARCH_LEFT: return "l_lo = -Sl reaches line 0 exactly";
        CASE_SEARCH_RIGHT: return "l_hi = Sl reaches line L - 1 exactly";
        CASE_CENTRE_CLAMPED: return "level centre clamped to N_D - 1";
        CASE_ONE_SAMPLE_LEVEL: return "level line of one sample";
        CASE_WHOLE_LINE: return "clipped footprint covers the whole level line";
        CASE_WHOLE_FRAME: return "clipped footprint covers every line";
        CASE_FINER_CENTRE: return "nonzero centre from a coarser D (s > 0)";
        CASE_COARSER_CENTRE: return "nonzero centre from a finer D (s < 0)";
        CASE_EQUAL_CENTRE: return "nonzero centre from an equal D (s = 0)";
        CASE_EMPTY: return "empty legal window";
        CASE_TIE_FINER_NEGATIVE: return "negative median exactly half way between centres, s > 0";
        CASE_TIE_COARSER_NEGATIVE: return "negative median exactly half way between centres, s < 0";
        CASE_TIE_EQUAL_NEGATIVE: return "negative median exactly half way between centres, s = 0";
        CASE_TIE_LATERAL_NEGATIVE: return "negative lateral median exactly half way between lines";
        default: return "?";
      endcase
    endfunction

    function void geom_clear();
      for (int i = 0; i < GEOM_CASES; i++) geom_count[i] = 0;
    endfunction

    // Count the cases of the job the model ran last, at every level
    function void geom_note(input job_t job);
      int info[16];
      int iz;
      int ix;
      int z;
      int x;
      int d;
      int level_samples;
      int raw_centre;
      int cz;
      int za0;
      int za1;
      int xl0;
      int xl1;
      int za0c;
      int za1c;
      int xl0c;
      int xl1c;
      int ca;
      int cl;
      int s;
      for (int k = 0; k < job.nz * job.nx; k++) begin
        iz = k % job.nz;
        ix = k / job.nz;
        z = job.z0 + iz * job.dz;
        x = job.x0 + ix * job.dx;
        for (int n = 0; n < job.levels; n++) begin
          ste_model_kernel_info(k, n, info);
          d = job.dlog[n];
          level_samples = (job.samples + (1 << d) - 1) >> d;
          raw_centre = (z + ((1 << d) >> 1)) >> d;
          cz = (raw_centre > level_samples - 1) ? level_samples - 1 : raw_centre;
          za0 = cz - job.ka[n] / 2;
          za1 = za0 + job.ka[n] - 1;
          xl0 = x - job.kl[n] / 2;
          xl1 = xl0 + job.kl[n] - 1;
          za0c = (za0 < 0) ? 0 : za0;
          za1c = (za1 > level_samples - 1) ? level_samples - 1 : za1;
          xl0c = (xl0 < 0) ? 0 : xl0;
          xl1c = (xl1 > job.lines - 1) ? job.lines - 1 : xl1;
          ca = info[INFO_CENTRE_A];
          cl = info[INFO_CENTRE_L];
          geom_count[CASE_CENTRE_CLAMPED] += (raw_centre > level_samples - 1);
          geom_count[CASE_ONE_SAMPLE_LEVEL] += (level_samples == 1);
          geom_count[CASE_FOOTPRINT_TOP] += (za0 == 0);
          geom_count[CASE_FOOTPRINT_BOTTOM] += (za1 == level_samples - 1);
          geom_count[CASE_FOOTPRINT_LEFT] += (xl0 == 0);
          geom_count[CASE_FOOTPRINT_RIGHT] += (xl1 == job.lines - 1);
          geom_count[CASE_WHOLE_LINE] += (za0c == 0) && (za1c == level_samples - 1);
          geom_count[CASE_WHOLE_FRAME] += (xl0c == 0) && (xl1c == job.lines - 1);
          geom_count[CASE_EMPTY] += (info[INFO_EMPTY] != 0);
          if (info[INFO_EMPTY] == 0) begin
            geom_count[CASE_SEARCH_TOP] += (job.sa[n] > 0) && (ca + za0c == job.sa[n]) &&
                (info[INFO_A_LO] == -job.sa[n]);
            geom_count[CASE_SEARCH_BOTTOM] += (job.sa[n] > 0) && (level_samples - 1 - za1c - ca == job.sa[n]) &&
                (info[INFO_A_HI] == job.sa[n]);
            geom_count[CASE_SEARCH_LEFT] += (job.sl[n] > 0) && (cl + xl0c == job.sl[n]) &&
                (info[INFO_L_LO] == -job.sl[n]);
            geom_count[CASE_SEARCH_RIGHT] += (job.sl[n] > 0) && (job.lines - 1 - xl1c - cl == job.sl[n]) &&
                (info[INFO_L_HI] == job.sl[n]);
          end
          if (n > 0) begin
            s = job.dlog[n-1] - d;
            if (s > 0) geom_count[CASE_FINER_CENTRE] += (ca != 0);
            if (s < 0) geom_count[CASE_COARSER_CENTRE] += (ca != 0);
            if (s == 0) geom_count[CASE_EQUAL_CENTRE] += (ca != 0);
          end
        end
      end
      geom_note_ties(job);
    endfunction

    // Count centres whose median lies exactly half way, where rounding toward plus infinity and rounding away
    // from zero differ, and check the model's centres against the rule
    function void geom_note_ties(input job_t job);
      int info[16];
      int field_u[];
      int field_v[];
      int window_u[9];
      int window_v[9];
      int count;
      int s;
      int held;
      int median_u;
      int median_v;
      int zi;
      int xi;
      int wrong;
      count = job.nz * job.nx;
      field_u = new[count];
      field_v = new[count];
      wrong = 0;
      for (int n = 1; n < job.levels; n++) begin
        for (int k = 0; k < count; k++) begin
          ste_model_kernel_info(k, n - 1, info);
          field_u[k] = info[INFO_U];
          field_v[k] = info[INFO_V];
        end
        s = job.dlog[n-1] - job.dlog[n];
        for (int k = 0; k < count; k++) begin
          for (int j = 0; j < 3; j++) begin
            for (int i = 0; i < 3; i++) begin
              zi = k % job.nz + i - 1;
              xi = k / job.nz + j - 1;
              zi = (zi < 0) ? 0 : ((zi > job.nz - 1) ? job.nz - 1 : zi);
              xi = (xi < 0) ? 0 : ((xi > job.nx - 1) ? job.nx - 1 : xi);
              window_u[3*j+i] = field_u[xi*job.nz+zi];
              window_v[3*j+i] = field_v[xi*job.nz+zi];
            end
          end
          for (int i = 1; i < 9; i++) begin
            for (int j = i; (j > 0) && (window_u[j-1] > window_u[j]); j--) begin
              held = window_u[j];
              window_u[j] = window_u[j-1];
              window_u[j-1] = held;
            end
            for (int j = i; (j > 0) && (window_v[j-1] > window_v[j]); j--) begin
              held = window_v[j];
              window_v[j] = window_v[j-1];
              window_v[j-1] = held;
            end
          end
          median_u = window_u[4];
          median_v = window_v[4];
          ste_model_kernel_info(k, n, info);
          if ((info[INFO_CENTRE_A] != ((median_u + (1 << (7 - s))) >>> (8 - s))) ||
              (info[INFO_CENTRE_L] != ((median_v + 128) >>> 8))) wrong++;
          if ((median_u < 0) && (((median_u + (1 << (7 - s))) % (1 << (8 - s))) == 0)) begin
            if (s > 0) geom_count[CASE_TIE_FINER_NEGATIVE]++;
            if (s < 0) geom_count[CASE_TIE_COARSER_NEGATIVE]++;
            if (s == 0) geom_count[CASE_TIE_EQUAL_NEGATIVE]++;
          end
          if ((median_v < 0) && (((median_v + 128) % 256) == 0)) geom_count[CASE_TIE_LATERAL_NEGATIVE]++;
        end
      end
      check(wrong == 0, $sformatf("model centres of tag %0d: %0d differ from the median rule", job.tag, wrong));
    endfunction

    function void geom_report();
      for (int i = 0; i < GEOM_CASES; i++) begin
        $display("%s: %0d kernel levels: %s", test_name, geom_count[i], geom_case_name(i));
      end
    endfunction

    function void geom_require(input int index);
      check(geom_count[index] > 0, $sformatf("case not reached: %s", geom_case_name(index)));
    endfunction

    // Run each job alone, note its cases while the model holds it, check every record, and check the counters
    // against the model's array beats: a busy cycle is one beat, Kl' ceil(Ka' / 16) beats a group
    task geom_run(input job_t jobs[$]);
      job_ctx ctx;
      longint beats;
      longint read_beats;
      foreach (jobs[i]) begin
        read_beats = mem.read_beats;
        ctx = new_job(jobs[i]);
        submit_ok(ctx);
        geom_note(jobs[i]);
        beats = 0;
        for (int n = 0; n < jobs[i].levels; n++) beats += ste_model_level_beats(n);
        wait_jobs(budget(jobs[i]));
        check(ctx.done, $sformatf("tag %0d did not complete", ctx.job.tag));
        $display("[%0d] %s: tag %0d read %0d beats, array beats %0d", sys.cycle, test_name, ctx.job.tag,
                 mem.read_beats - read_beats, beats);
        if (!ctx.done) continue;
        check(longint'(counter_busy) == beats, $sformatf("tag %0d: BUSY_CYCLES %0d, the model's array beats %0d",
                                                         ctx.job.tag, counter_busy, beats));
        for (int n = 0; n < MAX_LEVELS; n++) begin
          if (n < jobs[i].levels) begin
            check(counter_level[n] != 0, $sformatf("tag %0d: LEVEL%0d_CYCLES 0 on a used level", ctx.job.tag, n));
          end else begin
            check(counter_level[n] == 0, $sformatf("tag %0d: LEVEL%0d_CYCLES %0d on an unused level", ctx.job.tag, n,
                                                   counter_level[n]));
          end
        end
      end
      check(active.size() == 0, "jobs left in the queue");
    endtask

    // Junk around every line of a frame whose stride leaves gaps, without touching memory at or above 2^40
    function void junk_lines(input job_t job, input longint unsigned base);
      longint unsigned start;
      longint unsigned finish;
      for (int x = 0; x < job.lines; x++) begin
        start = base + longint'(x) * longint'(job.stride);
        finish = start + longint'(job.samples * SAMPLE_BYTES);
        junk(start - 48, 48);
        if (finish + 48 <= ADDRESS_TOP) junk(finish, 48);
      end
    endfunction


    // Write one line of samples, eight bytes to a write and the tail a sample at a time
    function void write_line(input longint unsigned addr, input int values[]);
      longint unsigned word;
      int per_word;
      int z;
      per_word = 8 / SAMPLE_BYTES;
      z = 0;
      while (z + per_word <= values.size()) begin
        word = 0;
        for (int i = 0; i < per_word; i++) begin
          if (BMODE) word[8*i+:8] = 8'(values[z+i]);
          else word[16*i+:16] = 16'(values[z+i]);
        end
        ste_mem_write64(addr + longint'(z * SAMPLE_BYTES), word);
        z += per_word;
      end
      for (; z < values.size(); z++) put_sample(addr, 0, 0, z, values[z]);
    endfunction

    // Full-scale samples of random sign in frame A and its margin lines, frame B the same moved by whole samples
    // and lines. Full-scale rf saturates the half-band stages, and 0 or 255 envelope gives the largest bmode samples.
    function void full_scale_frames(input job_t job, input int margin, input int tz, input int tx);
      int values[];
      values = new[job.samples];
      for (int x = -margin; x < job.lines + margin; x++) begin
        foreach (values[z]) begin
          if (BMODE) values[z] = ($urandom_range(0, 1) == 0) ? 0 : 255;
          else values[z] = ($urandom_range(0, 1) == 0) ? 32767 : -32768;
        end
        write_line(job.frame_a + longint'(x) * longint'(job.stride), values);
      end
      shifted_copy(job, tz, tx);
    endfunction

    // Frame A periodic over 512 samples and 8 lines, frame B a copy, so every lag of a whole period ties exactly
    function void periodic_frames(input job_t job);
      int pattern[8][512];
      int values[];
      values = new[job.samples];
      for (int x = 0; x < 8; x++) begin
        for (int z = 0; z < 512; z++) begin
          pattern[x][z] = BMODE ? int'($urandom_range(0, 255)) : int'($urandom_range(0, 24000)) - 12000;
        end
      end
      for (int x = 0; x < job.lines; x++) begin
        foreach (values[z]) values[z] = pattern[x%8][z%512];
        write_line(job.frame_a + longint'(x) * longint'(job.stride), values);
      end
      ste_mem_copy_frame(job.frame_a, job.frame_b, job.stride, job.samples * SAMPLE_BYTES, job.lines);
    endfunction

    // Frames on which every lag ties exactly: constant rf, or a bmode sawtooth of period 256 whose mean removal
    // leaves a constant away from the jumps
    function void tied_frames(input job_t job);
      int values[];
      if (!BMODE) begin
        void'(ste_mem_fill_pattern(PATTERN_CONSTANT, 0, BMODE, job.frame_a, job.stride, job.samples, job.lines, 1000,
                                   0, 0));
        void'(ste_mem_fill_pattern(PATTERN_CONSTANT, 0, BMODE, job.frame_b, job.stride, job.samples, job.lines, -700,
                                   0, 0));
        return;
      end
      values = new[job.samples];
      foreach (values[z]) values[z] = z % 256;
      for (int x = 0; x < job.lines; x++) begin
        write_line(job.frame_a + longint'(x) * longint'(job.stride), values);
        write_line(job.frame_b + longint'(x) * longint'(job.stride), values);
      end
    endfunction

    // Frame B holds each even line of frame A, from line 2, twice over, so a one-line kernel on an even line ties
    // exactly at lateral lags -2 and -1 and fits a lateral offset of exactly +0.5
    function void doubled_line_frames(input job_t job);
      void'(ste_mem_fill_pattern(PATTERN_RANDOM, int'($urandom), BMODE, job.frame_a, job.stride, job.samples,
                                 job.lines, BMODE ? 0 : 12000, 0, 0));
      for (int x = 0; x < job.lines; x++) begin
        ste_mem_copy_frame(job.frame_a + longint'(2 * (x / 2) + 2) * longint'(job.stride),
                           job.frame_b + longint'(x) * longint'(job.stride), job.stride, job.samples * SAMPLE_BYTES, 1);
      end
    endfunction

    // ------------------------------------------------------------------
    // Every corner of Ka, Kl, Sa and Sl at every D, inside the frame

    task test_geometry_corners();
      job_t jobs[$];
      job_t job;
      int ka;
      int kl;
      int sa;
      int sl;
      int scale;
      bit heavy;
      geom_clear();
      for (int d = 0; d < 4; d++) begin
        jobs.delete();
        scale = 1 << d;
        for (int c = 0; c < 16; c++) begin
          ka = ((c & 1) != 0) ? `ILL_MAX_KA : `ILL_MIN_KA;
          kl = ((c & 2) != 0) ? `ILL_MAX_KL : `ILL_MIN_KL;
          sa = ((c & 4) != 0) ? `ILL_MAX_SA : 0;
          sl = ((c & 8) != 0) ? `ILL_MAX_SL : 0;
          heavy = (c == 15);
          job = default_job();
          job.samples = (ka + 2 * sa + 50) * scale;
          job.lines = kl + 2 * sl + 4;
          job.window = 3 + 4 * (c % 8);
          job.mean_window = 16 << ((c + d) % 5);
          place_frames(job, 16 * $urandom_range(0, 2) + 2 * $urandom_range(0, 3), 0);
          speckle(job, (sa / 2 * 256 + 77) * scale, sl * 128 + 102, -5000, 30);
          set_level(job, 0, ka, kl, d, sa, sl);
          spread_grid(job, heavy ? 1 : 3, 2, (ka / 2 + sa + 5) * scale, kl / 2 + sl + 1);
          place_result(job);
          jobs.push_back(job);
        end

        // Full-scale samples under the largest and the smallest kernel
        for (int c = 0; c < 2; c++) begin
          ka = (c == 0) ? `ILL_MAX_KA : `ILL_MIN_KA;
          kl = (c == 0) ? `ILL_MAX_KL : `ILL_MIN_KL;
          sa = (c == 0) ? 8 : `ILL_MAX_SA;
          sl = (c == 0) ? 1 : `ILL_MAX_SL;
          job = default_job();
          job.samples = (ka + 2 * sa + 50) * scale;
          job.lines = kl + 2 * sl + 4;
          job.mean_window = (c == 0) ? 256 : 16;
          place_frames(job, 0, 4);
          full_scale_frames(job, 4, (c == 0) ? 3 * scale : -7 * scale, (c == 0) ? -1 : 3);
          set_level(job, 0, ka, kl, d, sa, sl);
          spread_grid(job, (c == 0) ? 2 : 3, 2, (ka / 2 + sa + 5) * scale, kl / 2 + sl + 1);
          place_result(job);
          jobs.push_back(job);
        end
        $display("[%0d] %s: 16 corners and 2 full-scale jobs at D = %0d", sys.cycle, test_name, scale);
        geom_run(jobs);
      end
      geom_report();
    endtask

    // ------------------------------------------------------------------
    // D in increasing, decreasing, mixed and equal order across the levels, with corner kernels and searches

    task test_level_orders();
      job_t jobs[$];
      job_t job;
      // log2 D of each level, one job a row: increasing, decreasing, mixed and equal
      int orders_rf[30] = '{0, 1, 3, 1, 2, 3, 3, 2, 1, 3, 1, 0, 3, 0, 2, 0, 3, 1, 2, 0, 3, 3, 3, 3, 0, 0, 0, 1, 3, 0};
      int orders_bmode[16] = '{0, 3, 3, 0, 1, 2, 2, 1, 2, 2, 0, 0, 3, 3, 0, 1};
      // Corners of Ka, Kl, Sa and Sl, rotated over the levels
      int corner_ka[5] = '{8, 256, 256, 8, 64};
      int corner_kl[5] = '{1, 15, 1, 15, 5};
      int corner_sa[5] = '{64, 0, 64, 0, 16};
      int corner_sl[5] = '{8, 0, 0, 8, 2};
      int orders;
      int corner;
      geom_clear();
      orders = BMODE ? 8 : 10;
      for (int o = 0; o < orders; o++) begin
        job = default_job();
        job.samples = 4096;
        job.lines = 32;
        job.levels = LEVELS_MAX;
        job.window = (o % 2 == 0) ? 31 : 7;
        job.threshold = 4000;
        job.mean_window = 16 << (o % 5);
        place_frames(job, 2 * $urandom_range(0, 40), 0);
        speckle(job, ((o % 2 == 0) ? 1 : -1) * (37 * 256 + 100), ((o % 2 == 0) ? 1 : -1) * (2 * 256 - 90), -10000, 30);
        for (int n = 0; n < LEVELS_MAX; n++) begin
          corner = (o + 2 * n) % 5;
          set_level(job, n, corner_ka[corner], corner_kl[corner], BMODE ? orders_bmode[2 * o + n] : orders_rf[3 * o + n],
                    corner_sa[corner], corner_sl[corner]);
        end
        spread_grid(job, 6, 4, 24, 4);
        place_result(job);
        jobs.push_back(job);
      end

      // The largest kernel and search at the finest level after a coarse D = 8 and a fine D = 1
      job = default_job();
      job.samples = 4096;
      job.lines = 40;
      job.levels = LEVELS_MAX;
      job.window = 31;
      place_frames(job, 0, 0);
      speckle(job, -45 * 256, -3 * 256, 0, 30);
      set_level(job, 0, 32, 3, 3, 8, 4);
      if (LEVELS_MAX == 3) set_level(job, 1, 64, 5, 0, 64, 2);
      set_level(job, LEVELS_MAX - 1, `ILL_MAX_KA, `ILL_MAX_KL, (LEVELS_MAX == 3) ? 2 : 0, `ILL_MAX_SA, `ILL_MAX_SL);
      set_grid(job, 1500, 1000, 2, 19, 1, 1);
      place_result(job);
      jobs.push_back(job);

      geom_run(jobs);
      jobs.delete();

      // Periodic frames tie at whole periods, so each coarse level takes its most negative lag and the finest
      // centre reaches -1,024 samples (rf, D 8, 8, 1) or -512 (bmode, D 8, 1)
      job = default_job();
      job.samples = `ILL_MAX_SAMPLES;
      job.lines = 48;
      job.levels = LEVELS_MAX;
      job.window = 31;
      job.mean_window = 256;
      place_frames(job, 0, 0);
      periodic_frames(job);
      set_level(job, 0, 32, 3, 3, `ILL_MAX_SA, `ILL_MAX_SL);
      if (LEVELS_MAX == 3) set_level(job, 1, 32, 3, 3, `ILL_MAX_SA, `ILL_MAX_SL);
      set_level(job, LEVELS_MAX - 1, 64, 5, 0, `ILL_MAX_SA, `ILL_MAX_SL);
      set_grid(job, 2000, 1000, 6, 36, 4, 3);
      place_result(job);
      jobs.push_back(job);
      geom_run(jobs);
      begin
        int info[16];
        int lowest_a;
        int lowest_l;
        lowest_a = 0;
        lowest_l = 0;
        for (int k = 0; k < job.nz * job.nx; k++) begin
          ste_model_kernel_info(k, LEVELS_MAX - 1, info);
          if (info[INFO_CENTRE_A] < lowest_a) lowest_a = info[INFO_CENTRE_A];
          if (info[INFO_CENTRE_L] < lowest_l) lowest_l = info[INFO_CENTRE_L];
        end
        $display("%s: periodic frames: finest centres reach %0d samples and %0d lines", test_name, lowest_a, lowest_l);
        check(lowest_a <= (BMODE ? -512 : -1024), "case not reached: finest centre not at the coarse levels' reach");
      end

      // Uncorrelated noise scatters the coarse peaks, so neighbouring kernels of one tile search far apart
      jobs.delete();
      job = default_job();
      job.samples = 2048;
      job.lines = 64;
      job.levels = LEVELS_MAX;
      job.mean_window = 32;
      place_frames(job, 0, 0);
      void'(ste_mem_fill_pattern(PATTERN_RANDOM, int'($urandom), BMODE, job.frame_a, job.stride, job.samples,
                                 job.lines, 0, 0, 0));
      void'(ste_mem_fill_pattern(PATTERN_RANDOM, int'($urandom), BMODE, job.frame_b, job.stride, job.samples,
                                 job.lines, 0, 0, 0));
      set_level(job, 0, 8, 1, 1, `ILL_MAX_SA, `ILL_MAX_SL);
      if (LEVELS_MAX == 3) set_level(job, 1, 8, 1, 1, `ILL_MAX_SA, `ILL_MAX_SL);
      set_level(job, LEVELS_MAX - 1, 64, 7, 0, 32, `ILL_MAX_SL);
      set_grid(job, 900, 4, 32, 28, 4, 2);
      place_result(job);
      jobs.push_back(job);
      geom_run(jobs);

      // Medians exactly half way between two centres and below zero, where rounding up and rounding away from
      // zero part: coarse peaks on tied frames sit at a_lo = -63 and -60 with offset 0, which a level of twice
      // or eight times the D halves to -31.5 or divides to -7.5 samples, and doubled lines give -1.5 lines
      jobs.delete();
      for (int t = 0; t < 3; t++) begin
        job = default_job();
        job.samples = (t == 2) ? 512 : 2048;
        job.lines = (t == 2) ? 24 : 16;
        job.levels = LEVELS_MAX;
        job.mean_window = 16;
        place_frames(job, 0, 0);
        if (t == 2) doubled_line_frames(job);
        else tied_frames(job);
        case (t)
          0: begin
            set_level(job, 0, 16, 3, 0, 63, 3);
            set_level(job, 1, 16, 3, 1, 5, 3);
            if (LEVELS_MAX == 3) set_level(job, 2, 16, 3, 3, 3, 1);
          end
          1: begin
            set_level(job, 0, 16, 3, 0, 60, 2);
            if (LEVELS_MAX == 3) set_level(job, 1, 16, 3, 0, 0, 0);
            set_level(job, LEVELS_MAX - 1, 8, 3, 3, 2, 1);
          end
          default: begin
            set_level(job, 0, 16, 1, 0, 8, 3);
            if (LEVELS_MAX == 3) set_level(job, 1, 16, 1, 1, 8, 2);
            set_level(job, LEVELS_MAX - 1, 16, 3, 0, 4, 2);
          end
        endcase
        if (t == 2) set_grid(job, 64, 48, 8, 4, 2, 8);
        else set_grid(job, 384, 256, 6, 6, 2, 3);
        place_result(job);
        jobs.push_back(job);
      end

      // Many small kernels moving back, with D halving from level to level, so some medians fall on quarter
      // and eighth samples exactly half way between two finer centres
      job = default_job();
      job.samples = 1024;
      job.lines = 24;
      job.levels = LEVELS_MAX;
      place_frames(job, 0, 0);
      speckle(job, -9 * 256 - 77, -256 - 77, -20000, 30);
      set_level(job, 0, 16, 1, LEVELS_MAX - 1, 8, 1);
      if (LEVELS_MAX == 3) set_level(job, 1, 16, 1, 1, 8, 1);
      set_level(job, LEVELS_MAX - 1, 16, 1, 0, 8, 1);
      set_grid(job, 100, 12, 64, 4, 1, 16);
      place_result(job);
      jobs.push_back(job);
      geom_run(jobs);
      geom_report();
      geom_require(CASE_TIE_FINER_NEGATIVE);
      geom_require(CASE_TIE_COARSER_NEGATIVE);
      geom_require(CASE_TIE_LATERAL_NEGATIVE);
      geom_require(CASE_FINER_CENTRE);
      geom_require(CASE_COARSER_CENTRE);
      geom_require(CASE_EQUAL_CENTRE);
    endtask

    // ------------------------------------------------------------------
    // Grids of one kernel, one row and one column, steps of 1 and of the largest value, and the most kernels

    task test_grid_shapes();
      job_t jobs[$];
      job_t job;
      job_t base;
      job_ctx ctx;
      int codes[$];
      job_t probes[$];
      string names[$];
      logic [31:0] data;
      geom_clear();

      // One kernel with steps that the single count leaves unused, at every level
      job = pyramid_job(512, 16, 5 * 256, 256);
      set_grid(job, 300, 16383, 1, 7, 511, 1);
      job.window = 31;
      place_result(job);
      jobs.push_back(job);

      // One kernel in each corner of the frame, steps 0
      job = pyramid_job(256, 9, -3 * 256, 0);
      set_grid(job, 0, 0, 1, 0, 0, 1);
      place_result(job);
      jobs.push_back(job);
      job.z0 = 255;
      job.x0 = 8;
      job.tag = next_tag++;
      place_result(job);
      jobs.push_back(job);

      // One row across 512 lines
      job = pyramid_job(256, 512, 6 * 256, -2 * 256 + 64);
      set_grid(job, 128, 1, 1, 1, 2, 256);
      job.window = 31;
      place_result(job);
      jobs.push_back(job);

      // One column of 256 kernels a sample apart
      job = pyramid_job(512, 8, 9 * 256, 128);
      set_grid(job, 120, 1, 256, 4, 1, 1);
      job.window = 3;
      place_result(job);
      jobs.push_back(job);

      // One column of 256 kernels over the largest line
      job = pyramid_job(`ILL_MAX_SAMPLES, 6, 11 * 256, 0);
      set_grid(job, 0, 32, 256, 5, 1, 1);
      job.window = 31;
      place_result(job);
      jobs.push_back(job);

      // The largest axial step, kernels at both line ends
      job = pyramid_job(`ILL_MAX_SAMPLES, 4, 4 * 256, 0);
      set_grid(job, 0, `ILL_MAX_SAMPLES - 1, 2, 0, 3, 2);
      place_result(job);
      jobs.push_back(job);

      // The largest lateral step, kernels on the first and last lines
      job = pyramid_job(96, `ILL_MAX_LINES, 2 * 256, 256);
      set_grid(job, 10, 75, 2, 0, `ILL_MAX_LINES - 1, 2);
      place_result(job);
      jobs.push_back(job);
      geom_run(jobs);
      jobs.delete();

      // The most kernels, steps of 1 in both axes, the field and record areas full
      job = default_job();
      job.samples = 320;
      job.lines = 32;
      job.levels = LEVELS_MAX;
      job.window = 31;
      place_frames(job, 0, 0);
      speckle(job, 3 * 256, 128, -20000, 30);
      set_level(job, 0, 8, 1, 2, 2, 1);
      if (LEVELS_MAX == 3) set_level(job, 1, 8, 1, 1, 2, 1);
      set_level(job, LEVELS_MAX - 1, 8, 1, 0, 2, 1);
      set_grid(job, 32, 1, 256, 0, 1, 32);
      place_result(job);
      jobs.push_back(job);

      // The most kernels laid out as 32 rows of 256 lines
      job = default_job();
      job.samples = 128;
      job.lines = 256;
      job.levels = 2;
      job.window = 17;
      place_frames(job, 0, 0);
      speckle(job, -2 * 256, 0, 0, 30);
      set_level(job, 0, 8, 1, 1, 1, 0);
      set_level(job, 1, 8, 1, 0, 1, 1);
      set_grid(job, 40, 1, 32, 0, 1, 256);
      place_result(job);
      jobs.push_back(job);
      geom_run(jobs);
      geom_report();
      geom_require(CASE_FOOTPRINT_TOP);
      geom_require(CASE_FOOTPRINT_BOTTOM);
      geom_require(CASE_FOOTPRINT_LEFT);
      geom_require(CASE_FOOTPRINT_RIGHT);

      // Tiles whose rectangles reach 1,024 and 512 words exactly or one word more, and a tile that holds the whole
      // largest line, fetched as 16,384 bytes (rf) in one line
      jobs.delete();
      job = speckle_job(6200, 24, 5 * 256, 128);
      set_level(job, 0, 64, 8, 0, 8, 4);
      set_grid(job, 60, 30, 200, 8, 8, 2);
      place_result(job);
      jobs.push_back(job);
      job = speckle_job(`ILL_MAX_SAMPLES, 3, 3 * 256, 0);
      job.levels = 2;
      set_level(job, 0, 8, 1, 3, 4, 0);
      set_level(job, 1, 8, 1, 0, 0, 0);
      set_grid(job, 4, 4092, 3, 0, 1, 3);
      place_result(job);
      jobs.push_back(job);

      // Uncorrelated noise scatters the peaks, so W 31 fits slopes over displacements of either sign up to the
      // coarse levels' reach, with the threshold at its lowest
      job = default_job();
      job.samples = 4096;
      job.lines = 4;
      job.levels = LEVELS_MAX;
      job.window = 31;
      job.threshold = -32768;
      place_frames(job, 0, 0);
      void'(ste_mem_fill_pattern(PATTERN_RANDOM, int'($urandom), BMODE, job.frame_a, job.stride, job.samples,
                                 job.lines, 0, 0, 0));
      void'(ste_mem_fill_pattern(PATTERN_RANDOM, int'($urandom), BMODE, job.frame_b, job.stride, job.samples,
                                 job.lines, 0, 0, 0));
      for (int n = 0; n < LEVELS_MAX; n++) set_level(job, n, 8, 1, 3, `ILL_MAX_SA, 0);
      set_grid(job, 1600, 8, 112, 1, 1, 2);
      place_result(job);
      jobs.push_back(job);

      // The same over a short column of the widest axial steps, every kernel inside each W 31 window
      job = default_job();
      job.samples = `ILL_MAX_SAMPLES;
      job.lines = 2;
      job.levels = LEVELS_MAX;
      job.window = 31;
      job.threshold = -32768;
      place_frames(job, 0, 0);
      void'(ste_mem_fill_pattern(PATTERN_RANDOM, int'($urandom), BMODE, job.frame_a, job.stride, job.samples,
                                 job.lines, 0, 0, 0));
      void'(ste_mem_fill_pattern(PATTERN_RANDOM, int'($urandom), BMODE, job.frame_b, job.stride, job.samples,
                                 job.lines, 0, 0, 0));
      for (int n = 0; n < LEVELS_MAX; n++) set_level(job, n, 8, 1, 3, `ILL_MAX_SA, 0);
      set_grid(job, 1600, 1650, 4, 0, 1, 2);
      place_result(job);
      jobs.push_back(job);
      geom_run(jobs);

      // Grid sums and products that would wrap a narrow adder are still refused
      set_stage("grid sums past the field widths", 200000);
      reg_write(`ILL_REG_IRQ_ENABLE, 0);
      base = speckle_job(`ILL_MAX_SAMPLES, 4, 0, 0);
      base.lines = `ILL_MAX_LINES;
      base.stride = base.samples * SAMPLE_BYTES;
      base.frame_a = alloc(64, 16, 0);
      base.frame_b = alloc(64, 16, 0);
      set_level(base, 0, 8, 1, 0, 0, 0);
      set_grid(base, 0, 1, 1, 0, 1, 1);
      place_result(base);
      job = base;
      set_grid(job, 1, 16383, 2, 0, 1, 1);
      probes.push_back(job);
      names.push_back("z0 + (nz - 1) dz = 2^14");
      codes.push_back(`ILL_ENTRY_GRID_RANGE);
      job = base;
      set_grid(job, 2, 16383, 3, 0, 1, 1);
      probes.push_back(job);
      names.push_back("z0 + (nz - 1) dz = 2^15");
      codes.push_back(`ILL_ENTRY_GRID_RANGE);
      job = base;
      set_grid(job, 0, 4096, 17, 0, 1, 1);
      probes.push_back(job);
      names.push_back("z0 + (nz - 1) dz = 2^16");
      codes.push_back(`ILL_ENTRY_GRID_RANGE);
      job = base;
      set_grid(job, 0, 8192, 129, 0, 1, 1);
      probes.push_back(job);
      names.push_back("z0 + (nz - 1) dz = 2^20");
      codes.push_back(`ILL_ENTRY_GRID_RANGE);
      job = base;
      set_grid(job, 32, 8224, 256, 0, 1, 1);
      probes.push_back(job);
      names.push_back("z0 + (nz - 1) dz = 2^21");
      codes.push_back(`ILL_ENTRY_GRID_RANGE);
      job = base;
      set_grid(job, 0, 1, 1, 1, 511, 2);
      probes.push_back(job);
      names.push_back("x0 + (nx - 1) dx = 2^9");
      codes.push_back(`ILL_ENTRY_GRID_RANGE);
      job = base;
      set_grid(job, 0, 1, 1, 2, 511, 3);
      probes.push_back(job);
      names.push_back("x0 + (nx - 1) dx = 2^10");
      codes.push_back(`ILL_ENTRY_GRID_RANGE);
      job = base;
      set_grid(job, 0, 1, 256, 0, 1, 33);
      probes.push_back(job);
      names.push_back("nz nx = 8,448");
      codes.push_back(`ILL_ENTRY_GRID_COUNT);
      job = base;
      set_grid(job, 0, 1, 256, 0, 1, 64);
      probes.push_back(job);
      names.push_back("nz nx = 2^14");
      codes.push_back(`ILL_ENTRY_GRID_COUNT);
      job = base;
      set_grid(job, 0, 1, 256, 0, 1, 256);
      probes.push_back(job);
      names.push_back("nz nx = 2^16");
      codes.push_back(`ILL_ENTRY_GRID_COUNT);
      job = base;
      set_grid(job, 0, 1, 511, 0, 1, 511);
      job.result = ADDRESS_TOP - 8 * 511 * 511 + 8;
      probes.push_back(job);
      names.push_back("records of the raw 511 x 511 counts end past 2^40");
      codes.push_back(`ILL_ENTRY_ADDRESS);
      job = base;
      set_grid(job, 0, 1, 511, 0, 1, 1);
      job.result = ADDRESS_TOP - 8 * 511;
      probes.push_back(job);
      names.push_back("records of nz 511 end at 2^40");
      codes.push_back(`ILL_ENTRY_GRID_COUNT);
      foreach (probes[i]) begin
        probes[i].tag = next_tag++;
        $display("[%0d] %s: probe '%s', expected code %0d", sys.cycle, test_name, names[i], codes[i]);
        ctx = new_job(probes[i]);
        submit(ctx, codes[i]);
        reg_read(`ILL_REG_STATUS, data);
        check(data[7:4] == 0, $sformatf("'%s' queued %0d jobs", names[i], data[7:4]));
      end
      reg_write(`ILL_REG_IRQ_STATUS, 32'hF);
      reg_write(`ILL_REG_IRQ_ENABLE, IRQ_DONE_ABORT);

      // A legal neighbour of the probes runs
      jobs.delete();
      job = speckle_job(`ILL_MAX_SAMPLES, 2, 256, 0);
      set_level(job, 0, 8, 1, 0, 0, 0);
      set_grid(job, 0, 8191, 2, 1, 511, 1);
      place_result(job);
      jobs.push_back(job);
      geom_run(jobs);
    endtask

    // ------------------------------------------------------------------
    // The smallest frames, kernels that touch each frame edge exactly, and strides far longer than the line

    task test_frame_limits();
      job_t jobs[$];
      job_t job;
      int scale;
      longint unsigned span;
      geom_clear();

      // The smallest frames, down to a level line of one sample
      for (int d = 0; d < 4; d++) begin
        job = default_job();
        job.samples = `ILL_MIN_SAMPLES;
        job.lines = 1;
        job.stride = `ILL_MIN_SAMPLES * SAMPLE_BYTES;
        job.mean_window = (d % 2 == 0) ? 256 : 16;
        place_frames(job, 0, 0);
        speckle(job, 128, 0, 0, 30);
        set_level(job, 0, `ILL_MAX_KA, `ILL_MAX_KL, d, `ILL_MAX_SA, `ILL_MAX_SL);
        set_grid(job, 0, 1, `ILL_MIN_SAMPLES, 0, 0, 1);
        job.window = 31;
        place_result(job);
        jobs.push_back(job);
      end
      job = default_job();
      job.samples = `ILL_MIN_SAMPLES;
      job.lines = `ILL_MAX_KL;
      job.levels = LEVELS_MAX;
      place_frames(job, 0, 0);
      speckle(job, -200, 300, 0, 30);
      set_level(job, 0, `ILL_MAX_KA, `ILL_MAX_KL, 3, `ILL_MAX_SA, `ILL_MAX_SL);
      if (LEVELS_MAX == 3) set_level(job, 1, 8, 1, 0, 3, 2);
      set_level(job, LEVELS_MAX - 1, 8, 3, 1, 2, 1);
      set_grid(job, 0, 1, `ILL_MIN_SAMPLES, 0, 1, `ILL_MAX_KL);
      place_result(job);
      jobs.push_back(job);
      job = default_job();
      job.samples = 9;
      job.lines = 2;
      place_frames(job, 0, 0);
      speckle(job, 300, 100, 0, 30);
      set_level(job, 0, 8, 1, 0, 1, 1);
      set_grid(job, 0, 4, 3, 0, 1, 2);
      place_result(job);
      jobs.push_back(job);
      job = default_job();
      job.samples = 16;
      job.lines = 3;
      job.levels = 2;
      place_frames(job, 0, 0);
      speckle(job, 500, 0, 0, 30);
      set_level(job, 0, 8, 1, 3, 1, 1);
      set_level(job, 1, 8, 2, 0, 4, 1);
      set_grid(job, 0, 3, 6, 0, 1, 3);
      place_result(job);
      jobs.push_back(job);
      geom_run(jobs);
      jobs.delete();
      geom_require(CASE_ONE_SAMPLE_LEVEL);
      geom_require(CASE_WHOLE_LINE);
      geom_require(CASE_WHOLE_FRAME);

      // Footprints and search windows that reach each frame edge exactly, and centres clamped at the line end
      for (int d = 0; d < 4; d++) begin
        scale = 1 << d;
        for (int side = 0; side < 3; side++) begin
          job = default_job();
          // The third job's line ends one sample into a last level sample, most of which lies past the frame
          job.samples = 160 * scale + ((side == 2) ? 1 : 0);
          job.lines = 20;
          job.mean_window = 16 << d;
          place_frames(job, 2 * $urandom_range(0, 9), 0);
          speckle(job, (side == 0) ? -3 * 256 * scale : 3 * 256 * scale, (side == 0) ? -256 : 256, 0, 30);
          set_level(job, 0, 32, 5, d, 16, 3);
          if (side == 0) set_grid(job, 14 * scale, scale, 21, 2, 3, 6);
          else set_grid(job, job.samples - 1 - 21 * scale, scale, 22, 2, 3, 6);
          if (side == 2) job.mean_window = 256;
          place_result(job);
          jobs.push_back(job);
        end
      end
      geom_run(jobs);
      jobs.delete();
      for (int i = 0; i <= CASE_CENTRE_CLAMPED; i++) geom_require(i);

      // The largest stride with 512 lines, frame B ending at 2^40 and frame A across a 2^38 boundary
      job = default_job();
      job.samples = 64;
      job.lines = `ILL_MAX_LINES;
      job.stride = BMODE ? 24'hFF_FFFF : 24'hFF_FFFE;
      job.mean_window = 256;
      span = longint'(job.lines - 1) * longint'(job.stride) + longint'(job.samples * SAMPLE_BYTES);
      job.frame_b = ADDRESS_TOP - span;
      job.frame_a = 64'h40_0000_0000 - 256 * longint'(job.stride) + (BMODE ? 7 : 6);
      speckle(job, 5 * 256, 2 * 256, 0, 30);
      junk_lines(job, job.frame_a);
      junk_lines(job, job.frame_b);
      set_level(job, 0, 16, 15, 0, 8, 8);
      set_grid(job, 10, 14, 4, 0, 170, 4);
      place_result(job);
      jobs.push_back(job);

      // The largest line and stride, frame A across 2^32, decimated then full rate
      job = default_job();
      job.samples = `ILL_MAX_SAMPLES;
      job.lines = 8;
      job.levels = 2;
      job.mean_window = 256;
      job.stride = BMODE ? 24'hFF_FFFF : 24'hFF_FFFE;
      job.frame_a = 64'h1_0000_0000 - 3 * longint'(job.stride) - (BMODE ? 1001 : 1000);
      job.frame_b = 64'h20_0000_0000 + (BMODE ? 3 : 2);
      speckle(job, 40 * 256, 128, -10000, 30);
      junk_lines(job, job.frame_a);
      junk_lines(job, job.frame_b);
      set_level(job, 0, `ILL_MAX_KA, 3, 3, 16, 2);
      set_level(job, 1, 64, 5, 0, 8, 1);
      set_grid(job, 100, 2660, 4, 1, 5, 2);
      place_result(job);
      jobs.push_back(job);

      // A stride just past a power of two, so line starts walk across 4 KB pages
      job = default_job();
      job.samples = 1000;
      job.lines = 24;
      job.stride = (1 << 23) + (BMODE ? 3 : 2);
      job.frame_a = 64'h10_0000_0000 + 4096 - 10;
      job.frame_b = 64'h18_0000_0000 + 4096 - 2;
      speckle(job, -6 * 256, -256, 5000, 30);
      junk_lines(job, job.frame_a);
      junk_lines(job, job.frame_b);
      set_level(job, 0, 48, 7, 1, 20, 3);
      spread_grid(job, 8, 5, 0, 0);
      place_result(job);
      jobs.push_back(job);
      geom_run(jobs);
      geom_report();

      // Frame and record ends past 2^40, some of which wrap a 40-bit adder back into range
      set_stage("ends past 2^40", 200000);
      reg_write(`ILL_REG_IRQ_ENABLE, 0);
      for (int p = 0; p < 5; p++) begin
        job_ctx ctx;
        string name;
        job = jobs[0];
        job.tag = next_tag++;
        case (p)
          0: begin job.frame_a = ADDRESS_TOP - 16; name = "frame A from 2^40 - 16 over 512 lines of the largest stride"; end
          1: begin job.frame_b = ADDRESS_TOP - 16; name = "frame B from 2^40 - 16 over 512 lines of the largest stride"; end
          2: begin
            job.frame_b = ADDRESS_TOP - longint'(job.lines - 1) * longint'(job.stride) - longint'(job.samples * SAMPLE_BYTES) + 2;
            name = "frame B ends 2 bytes past 2^40";
          end
          3: begin job.result = ADDRESS_TOP - 8; name = "16 records from 2^40 - 8"; end
          default: begin
            job.frame_a = ADDRESS_TOP - 64'h1_0000_0000;
            name = "frame A from 2^40 - 2^32 over 512 lines of the largest stride";
          end
        endcase
        $display("[%0d] %s: probe '%s', expected code %0d", sys.cycle, test_name, name, `ILL_ENTRY_ADDRESS);
        ctx = new_job(job);
        submit(ctx, `ILL_ENTRY_ADDRESS);
      end
      reg_write(`ILL_REG_IRQ_STATUS, 32'hF);
      reg_write(`ILL_REG_IRQ_ENABLE, IRQ_DONE_ABORT);
    endtask

    task run_geom_test(output bit found);
      found = 1'b1;
      case (test_name)
        "geometry_corners": test_geometry_corners();
        "level_orders": test_level_orders();
        "grid_shapes": test_grid_shapes();
        "frame_limits": test_frame_limits();
        default: found = 1'b0;
      endcase
    endtask
