// Memory master tests

    localparam logic [1:0] RESP_EXOKAY = 2'b01;
    localparam longint unsigned PAGE_BYTES = 4096;
    localparam int DMA_CASE_WAIT = 40000;

    // Return the memory knobs of these tests to their defaults
    function void clear_dma_knobs();
      tb.u_mem.error_beat_pick = 0;
      tb.u_mem.error_beat_after = 0;
      tb.u_mem.error_beat_addr = 0;
      tb.u_mem.error_follow_resp = RESP_OKAY;
      tb.u_mem.hold_read_data = 1'b0;
      tb.u_mem.hold_write_data = 1'b0;
      tb.u_mem.hold_write_responses = 1'b0;
      tb.u_mem.aw_after_w = 1'b0;
      tb.u_mem.error_b_after_read = 1'b0;
      tb.u_mem.error_waits_for_request = 1'b0;
      tb.u_mem.error_request_wait_since = 0;
      tb.u_mem.hold_write_addresses = 1'b0;
      tb.u_mem.error_ar_pending = 1'b0;
      tb.u_mem.error_aw_pending = 1'b0;
      tb.u_mem.error_beat_index = -1;
      tb.u_mem.error_burst_beats = 0;
      tb.u_mem.follow_read_errors = 0;
      tb.u_mem.follow_write_errors = 0;
      tb.u_mem.error_pair = 1'b0;
      tb.u_mem.error_pair_since = 0;
      tb.u_mem.errors_met_cycle = 0;
      tb.u_mem.errors_met_read_addr = 0;
      tb.u_mem.errors_met_write_addr = 0;
      mem.hold_reads = 1'b0;
    endfunction

    function logic [1:0] error_code();
      return ($urandom_range(0, 1) == 0) ? RESP_SLVERR : RESP_DECERR;
    endfunction

    function string resp_name(input logic [1:0] resp);
      case (resp)
        RESP_OKAY: return "OKAY";
        RESP_EXOKAY: return "EXOKAY";
        RESP_SLVERR: return "SLVERR";
        default: return "DECERR";
      endcase
    endfunction

    // The job of the error tests, with many read and write bursts
    function job_t dma_error_shape();
      job_t job;
      job = speckle_job(512, 16, 800, 200);
      set_level(job, 0, 16, 1, 0, 8, 1);
      inner_grid(job, 48, 8);
      place_result(job);
      return job;
    endfunction

    // Run a job that the armed memory makes abort, and check the abort report
    task dma_abort_job(input job_t job, input bit write_error, output job_ctx ctx);
      logic [31:0] irq_status;
      mem.watch_lo = job.result;
      mem.watch_hi = job.result + 8 * longint'(job.nz * job.nx);
      ctx = new_job(job);
      ctx.expect_abort = 1'b1;
      submit_ok(ctx);
      wait_jobs(budget(job));
      mem.disarm_errors();
      check(mem.error_seen, "case not reached: the master took no error response");
      if (!mem.error_seen) return;
      check(mem.error_write == write_error, $sformatf("the first error came on the %s channel",
                                                      mem.error_write ? "write" : "read"));
      check(ctx.aborted, $sformatf("job with a %s response did not abort", resp_name(mem.error_seen_resp)));
      reg_expect(`ILL_REG_STATUS, 32'h3, 32'h2, "STATUS halted and idle after the abort");
      reg_read(`ILL_REG_IRQ_STATUS, irq_status);
      irq_seen |= irq_status;
      check(irq_seen[1], "abort cause not set after COMPLETION showed the abort");
      if (irq_status[3:0] != 0) reg_write(`ILL_REG_IRQ_STATUS, irq_status);
    endtask

    // ------------------------------------------------------------------
    // Read errors on one beat of a burst

    // Frames with packed lines whose starts sit inside a beat, so one beat holds the end of a line and the
    // start of the next
    function job_t packed_line_job();
      job_t job;
      longint unsigned span;
      int misalign;
      job = default_job();
      job.samples = BMODE ? 80 : 72;
      job.lines = 10;
      job.stride = job.samples * SAMPLE_BYTES;
      span = longint'(job.stride) * longint'(job.lines) + 256;
      misalign = BMODE ? pick(1, 15) : 2 * pick(1, 7);
      job.frame_a = alloc(span, 4096, 128 + longint'(misalign));
      junk(job.frame_a - 128, span + 128);
      misalign = BMODE ? pick(1, 15) : 2 * pick(1, 7);
      job.frame_b = alloc(span, 4096, 128 + longint'(misalign));
      junk(job.frame_b - 128, span + 128);
      speckle(job, 300, 100, -5000, 30);
      set_level(job, 0, 16, 3, 0, 12, 1);
      set_grid(job, 8, 28, 3, 1, 3, 3);
      place_result(job);
      return job;
    endfunction

    task read_beat_case(input string name, input int pick_mode, input bit frame_a, input int line);
      job_t job;
      job_ctx ctx;
      longint unsigned target;
      longint unsigned failed_beat;

      set_stage($sformatf("read error on %s", name), 0);
      clear_dma_knobs();
      job = (pick_mode != 0) ? dma_error_shape() : packed_line_job();
      mem.random_traffic(1);
      mem.b_delay_min = 10;
      mem.b_delay_max = 40;
      mem.arm_errors();
      mem.error_resp = error_code();
      target = 0;
      if (pick_mode != 0) begin
        tb.u_mem.error_beat_pick = pick_mode;
        tb.u_mem.error_beat_after = pick(2, 24);
      end else begin
        target = ((frame_a ? job.frame_a : job.frame_b) + longint'(line) * longint'(job.stride)) & ~64'hF;
        tb.u_mem.error_beat_addr = target;
      end
      $display("%s: %s answers %s", test_name, name, resp_name(mem.error_resp));
      dma_abort_job(job, 1'b0, ctx);
      failed_beat = mem.error_addr + 16 * longint'(tb.u_mem.error_beat_index);
      $display("  error taken on beat %0d of a %0d-beat burst at %h (beat %h)", tb.u_mem.error_beat_index,
               tb.u_mem.error_burst_beats, mem.error_addr, failed_beat);
      case (pick_mode)
        1: check(mem.error_seen && (tb.u_mem.error_beat_index > 0) &&
                 (tb.u_mem.error_beat_index < tb.u_mem.error_burst_beats - 1),
                 $sformatf("case not reached: %s", name));
        2: check(mem.error_seen && (tb.u_mem.error_burst_beats > 2) &&
                 (tb.u_mem.error_beat_index == tb.u_mem.error_burst_beats - 1),
                 $sformatf("case not reached: %s", name));
        default: check(mem.error_seen && (failed_beat == target) && (tb.u_mem.error_beat_index > 0),
                       $sformatf("case not reached: %s (beat %h inside a burst)", name, target));
      endcase
      clear_dma_knobs();
      follow_up_job();
    endtask

    task test_read_error_beat();
      read_beat_case("a middle beat", 1, 1'b0, 0);
      read_beat_case("the last beat", 2, 1'b0, 0);
      read_beat_case("the beat of frame B shared by the end of line 4 and the start of line 5", 0, 1'b0, 5);
      read_beat_case("the beat of frame A shared by the end of line 3 and the start of line 4", 0, 1'b1, 4);
    endtask

    // ------------------------------------------------------------------
    // Every response other than OKAY aborts, and the first error is the one reported

    task test_error_response_kinds();
      job_t job;
      job_ctx ctx;
      logic [1:0] first;
      logic [1:0] later;

      // EXOKAY on a read burst and on a write burst
      for (int direction = 0; direction < 2; direction++) begin
        set_stage($sformatf("EXOKAY on a %s burst", direction ? "write" : "read"), 0);
        clear_dma_knobs();
        job = dma_error_shape();
        mem.random_traffic(1);
        mem.b_delay_min = 10;
        mem.b_delay_max = 60;
        mem.arm_errors();
        mem.error_resp = RESP_EXOKAY;
        if (direction == 0) mem.error_read_burst = pick(3, 20);
        else mem.error_write_burst = pick(1, 3);
        dma_abort_job(job, direction == 1, ctx);
        follow_up_job();
      end

      // A read error while a record burst is part-sent, then every later response fails with another code
      set_stage("read error first, later errors on both channels", 0);
      clear_dma_knobs();
      job = dma_error_shape();
      mem.random_traffic(1);
      mem.b_delay_min = 10;
      mem.b_delay_max = 40;
      mem.arm_errors();
      first = error_code();
      later = (first == RESP_SLVERR) ? RESP_DECERR : RESP_SLVERR;
      mem.error_resp = first;
      mem.error_read_on_open_write = 1'b1;
      tb.u_mem.error_follow_resp = later;
      error_watch_on = 1'b1;
      fork
        watch_error_state();
      join_none
      dma_abort_job(job, 1'b0, ctx);
      error_watch_on = 1'b0;
      $display("  first error %s, then %0d read beats and %0d write responses answered %s", resp_name(first),
               tb.u_mem.follow_read_errors, tb.u_mem.follow_write_errors, resp_name(later));
      check(tb.u_mem.follow_write_errors > 0, "case not reached: no write response failed after the read error");
      if (mem.error_seen) check_error_image(ctx);
      clear_dma_knobs();
      follow_up_job();

      // A write error with reads outstanding, then every later response fails with another code
      set_stage("write error first, later errors on both channels", 0);
      clear_dma_knobs();
      job = dma_error_shape();
      mem.random_traffic(1);
      mem.read_latency_min = 150;
      mem.read_latency_max = 300;
      mem.b_delay_min = 10;
      mem.b_delay_max = 40;
      mem.arm_errors();
      first = error_code();
      later = (first == RESP_SLVERR) ? RESP_DECERR : RESP_SLVERR;
      mem.error_resp = first;
      mem.error_write_burst = 2;
      tb.u_mem.error_follow_resp = later;
      tb.u_mem.error_b_after_read = 1'b1;
      tb.u_mem.error_b_wait_since = 0;
      dma_abort_job(job, 1'b1, ctx);
      $display("  first error %s, then %0d read beats and %0d write responses answered %s", resp_name(first),
               tb.u_mem.follow_read_errors, tb.u_mem.follow_write_errors, resp_name(later));
      check(tb.u_mem.follow_read_errors > 0, "case not reached: no read beat failed after the write error");
      clear_dma_knobs();
      follow_up_job();
    endtask

    // ------------------------------------------------------------------
    // Frame and record placement

    // Frames at a chosen offset in the page and a chosen stride, with junk around them
    function void place_frames_at(inout job_t job, input longint unsigned page_a, input longint unsigned page_b,
                                  input int offset_a, input int offset_b);
      longint unsigned span;
      span = longint'(job.stride) * longint'(job.lines) + 256;
      job.frame_a = (page_a == 0) ? alloc(span, 4096, longint'(offset_a)) : page_a + longint'(offset_a);
      junk(job.frame_a - 128, span + 128);
      job.frame_b = (page_b == 0) ? alloc(span, 4096, longint'(offset_b)) : page_b + longint'(offset_b);
      junk(job.frame_b - 128, span + 128);
    endfunction

    // Records at a chosen address, with the guard band around them
    function void place_result_at(inout job_t job, input longint unsigned addr);
      longint unsigned count;
      count = longint'(job.nz) * longint'(job.nx);
      job.result = addr;
      for (longint unsigned a = job.result - 64; a < job.result + 8 * count + 64; a += 8) begin
        ste_mem_write64(a, RESULT_FILL);
      end
    endfunction

    // Note the offsets in the beat of every line start and line end of a frame
    function void note_line_offsets(input job_t job, inout bit starts[16], inout bit ends[16]);
      longint unsigned line_start;
      for (int x = 0; x < job.lines; x++) begin
        line_start = job.frame_a + longint'(x) * longint'(job.stride);
        starts[line_start[3:0]] = 1'b1;
        ends[4'(line_start + longint'(job.samples * SAMPLE_BYTES) - 1)] = 1'b1;
        line_start = job.frame_b + longint'(x) * longint'(job.stride);
        starts[line_start[3:0]] = 1'b1;
        ends[4'(line_start + longint'(job.samples * SAMPLE_BYTES) - 1)] = 1'b1;
      end
    endfunction

    task test_dma_alignment_pages();
      job_t jobs[$];
      job_t job;
      bit starts[16];
      bit ends[16];
      int offsets;
      int start_count;
      int end_count;
      int residue;
      int line_bytes;
      longint unsigned page;
      longint unsigned span;

      foreach (starts[i]) begin
        starts[i] = 1'b0;
        ends[i] = 1'b0;
      end

      // Every base offset in the beat, strides at every residue, half the frames starting near a page end
      set_stage("frames at every offset in the beat", 0);
      offsets = BMODE ? 16 : 8;
      for (int i = 0; i < offsets; i++) begin
        int offset_a;
        int offset_b;
        int page_offset;
        job = default_job();
        job.samples = 40 + 5 * i;
        job.lines = 16;
        line_bytes = job.samples * SAMPLE_BYTES;
        residue = BMODE ? (7 * i + 1) % 16 : 2 * ((3 * i + 1) % 8);
        job.stride = line_bytes + (residue - line_bytes % 16 + 16) % 16 + 16 * pick(0, 2);
        offset_a = BMODE ? i : 2 * i;
        offset_b = BMODE ? (5 * i + 3) % 16 : 2 * ((5 * i + 3) % 8);
        page_offset = (i % 2 == 1) ? 4096 - 96 : 128;
        place_frames_at(job, 0, 0, page_offset + offset_a, page_offset + offset_b);
        speckle(job, pick(-600, 600), pick(-200, 200), -8000, 30);
        set_level(job, 0, 16, 3, (i % 4 == 3) ? 1 : 0, 8, 1);
        set_grid(job, 8 << job.dlog[0], (job.samples - 17 * (1 << job.dlog[0])) / 2, 3, 1, 3, 5);
        place_result(job);
        note_line_offsets(job, starts, ends);
        jobs.push_back(job);
      end
      mem.random_traffic(1);
      run_jobs(jobs);
      jobs.delete();

      // Frames whose lines carry across 2^32 and across 2^39, lines that step back 2 bytes a line over a
      // page boundary, and records across 2^34
      set_stage("frames across address carries", 0);
      job = default_job();
      job.samples = 200;
      job.lines = 12;
      job.stride = job.samples * SAMPLE_BYTES + 6;
      place_frames_at(job, 40'h01_FFFF_F000, 40'h7F_FFFF_F000, 4096 - 5 * job.stride + (BMODE ? 3 : 2),
                      4096 - 3 * job.stride - (BMODE ? 7 : 6));
      speckle(job, 500, 150, -8000, 30);
      set_level(job, 0, 32, 3, 0, 12, 2);
      spread_grid(job, 4, 4, 20, 1);
      place_result_at(job, 40'h04_0000_0000 - 8 * 7);
      note_line_offsets(job, starts, ends);
      jobs.push_back(job);

      job = default_job();
      job.samples = 300;
      job.lines = 14;
      job.stride = 4096 - 2;
      span = longint'(job.stride) * longint'(job.lines) + 8192;
      page = alloc(span, 4096, 0);
      place_frames_at(job, page, alloc(span, 4096, 0), 4096 - 3 * SAMPLE_BYTES * 16 - 4, 4096 - 16 * 7 - 2);
      speckle(job, -400, 100, -8000, 30);
      set_level(job, 0, 24, 3, 0, 10, 1);
      spread_grid(job, 5, 4, 30, 2);
      place_result(job);
      note_line_offsets(job, starts, ends);
      jobs.push_back(job);
      mem.random_traffic(2);
      run_jobs(jobs);
      jobs.delete();

      start_count = 0;
      end_count = 0;
      foreach (starts[i]) begin
        start_count += starts[i];
        end_count += ends[i];
      end
      $display("%s: line starts at %0d and line ends at %0d offsets in the beat", test_name, start_count, end_count);
      check(start_count == offsets, $sformatf("case not reached: line starts at %0d of %0d offsets", start_count,
                                               offsets));
      check(end_count == offsets, $sformatf("case not reached: line ends at %0d of %0d offsets", end_count,
                                             offsets));

      // Records next to a page boundary: the first record alone before it, the last one exactly at it from
      // both beat halves, one record past it, a long run over several pages, and jobs of one and two records
      set_stage("records at page boundaries", 0);
      for (int c = 0; c < 8; c++) begin
        int count;
        longint unsigned lead;
        job = default_job();
        job.samples = 300;
        job.lines = 8;
        place_frames(job, 16, 0);
        speckle(job, 200, 0, -8000, 30);
        set_level(job, 0, 8, 1, 0, (c == 4) ? 0 : 2, 0);
        case (c)
          0: begin count = 64; lead = 8; end
          1: begin count = 64; lead = 512; end
          2: begin count = 63; lead = 504; end
          3: begin count = 65; lead = 512; end
          4: begin count = 2048; lead = 8 * 1001; end
          5: begin count = 1; lead = 8; end
          6: begin count = 2; lead = 8; end
          default: begin count = 1; lead = 0; end
        endcase
        if (count == 2048) set_grid(job, 20, 1, 256, 0, 1, 8);
        else if (count <= 2) set_grid(job, 40, 3, count, 2, 1, 1);
        else if (count == 63) set_grid(job, 20, 3, 21, 1, 2, 3);
        else if (count == 65) set_grid(job, 20, 3, 13, 0, 1, 5);
        else set_grid(job, 20, 3, 16, 0, 2, 4);
        page = alloc(8 * longint'(count) + 3 * PAGE_BYTES, PAGE_BYTES, 0) + 2 * PAGE_BYTES;
        place_result_at(job, page - lead);
        $display("%s: %0d records from %h, %0d bytes before the page at %h", test_name, count, job.result, lead,
                 page);
        jobs.push_back(job);
      end
      mem.random_traffic(1);
      run_jobs(jobs);
    endtask

    // ------------------------------------------------------------------
    // Long stalls on each channel

    longint stall_ar_waiting;
    int stall_writes_during_b_hold;
    bit stall_r_gap_in_burst;
    bit stall_aw_before_w;
    int stall_phases;
    bit stall_stop;
    bit stall_done;

    // Wait a number of cycles, or less once the job has ended
    task stall_cycles(input int count);
      for (int i = 0; (i < count) && !stall_stop; i++) @(negedge sys.aclk);
    endtask

    // Hold each channel in turn while the job runs
    task drive_stalls();
      bit seen;
      int bursts;
      stall_phases = 0;

      // RVALID held low for 3,000 cycles inside a burst, tried again when the presented beat ended the burst
      for (int attempt = 0; (attempt < 8) && !stall_r_gap_in_burst && !stall_stop; attempt++) begin
        while (!tb.u_mem.read_part_returned && !stall_stop) @(negedge sys.aclk);
        if (stall_stop) break;
        tb.u_mem.hold_read_data = 1'b1;
        stall_cycles(3000);
        stall_r_gap_in_burst = tb.u_mem.read_part_returned && !stall_stop;
        tb.u_mem.hold_read_data = 1'b0;
        $display("[%0d] %s: read data held 3000 cycles, %s", sys.cycle, test_name,
                 stall_r_gap_in_burst ? "inside a burst" : "between bursts");
      end
      if (stall_r_gap_in_burst) stall_phases++;

      // ARREADY held low for 5,000 cycles
      stall_cycles(200);
      if (!stall_stop) begin
        mem.hold_reads = 1'b1;
        stall_ar_waiting = 0;
        for (int i = 0; (i < 5000) && !stall_stop; i++) begin
          @(negedge sys.aclk);
          stall_ar_waiting += (tb.m_axi_arvalid === 1'b1);
        end
        mem.hold_reads = 1'b0;
        $display("[%0d] %s: arready held 5000 cycles, arvalid waiting %0d of them", sys.cycle, test_name,
                 stall_ar_waiting);
        stall_phases++;
      end

      // W held from a moment with no write burst open until an address is taken, then 3,000 cycles more
      while ((mem.open_write_bursts != 0) && !stall_stop) @(negedge sys.aclk);
      tb.u_mem.hold_write_data = 1'b1;
      while ((mem.open_write_bursts == 0) && !stall_stop) @(negedge sys.aclk);
      if (!stall_stop) begin
        $display("[%0d] %s: write address taken with write data held, %s", sys.cycle, test_name,
                 mem.write_part_sent ? "one beat slipped through" : "no beat sent");
        stall_cycles(3000);
        stall_aw_before_w = (mem.open_write_bursts > 0) && !stall_stop;
        $display("[%0d] %s: write data held 3000 cycles after the address, %0d write bursts open", sys.cycle,
                 test_name, mem.open_write_bursts);
        if (stall_aw_before_w) stall_phases++;
      end
      tb.u_mem.hold_write_data = 1'b0;

      // BVALID held for 6,000 cycles while later writes go on
      while ((tb.u_mem.responses_waiting == 0) && !stall_stop) @(negedge sys.aclk);
      if (!stall_stop) begin
        tb.u_mem.hold_write_responses = 1'b1;
        bursts = mem.write_bursts;
        stall_cycles(6000);
        stall_writes_during_b_hold = mem.write_bursts - bursts;
        tb.u_mem.hold_write_responses = 1'b0;
        $display("[%0d] %s: write responses held 6000 cycles, %0d write bursts taken meanwhile, %0d responses waiting",
                 sys.cycle, test_name, stall_writes_during_b_hold, tb.u_mem.responses_waiting);
        if (!stall_stop) stall_phases++;
      end
      stall_done = 1'b1;
    endtask

    task test_stall_channels_long();
      job_t job;
      job_ctx ctx;

      // Long holds on each channel in one job
      clear_dma_knobs();
      stall_ar_waiting = 0;
      stall_writes_during_b_hold = 0;
      stall_r_gap_in_burst = 1'b0;
      stall_aw_before_w = 1'b0;
      job = speckle_job(1024, 16, 900, 200);
      set_level(job, 0, 16, 1, 0, 12, 1);
      inner_grid(job, 64, 12);
      place_result(job);
      mem.random_traffic(0);
      mem.arm_errors();
      ctx = new_job(job);
      submit_ok(ctx);
      stall_stop = 1'b0;
      stall_done = 1'b0;
      fork
        drive_stalls();
      join_none
      wait_jobs(budget(job) + 100000);
      stall_stop = 1'b1;
      while (!stall_done) @(negedge sys.aclk);
      clear_dma_knobs();
      check(stall_phases == 4, $sformatf("case not reached: %0d of 4 stall phases ran within the job", stall_phases));
      check(stall_r_gap_in_burst, "case not reached: read data not held inside a burst");
      check(stall_ar_waiting >= 1000, $sformatf("case not reached: arvalid waited %0d cycles under the arready hold",
                                                stall_ar_waiting));
      check(stall_aw_before_w, "case not reached: no write address taken long before its data");
      check(stall_writes_during_b_hold > 0, "case not reached: no write burst taken while a write response was held");

      // A slave that takes a write address only once its first data beat has arrived
      set_stage("write address after write data", 0);
      job = speckle_job(512, 16, -700, 100);
      set_level(job, 0, 16, 1, 0, 8, 1);
      inner_grid(job, 48, 8);
      place_result(job);
      mem.random_traffic(1);
      tb.u_mem.w_beats_before_aw = 0;
      tb.u_mem.aw_after_w_releases = 0;
      tb.u_mem.aw_after_w = 1'b1;
      run_job(job);
      $display("%s: %0d write beats taken ahead of their address, %0d addresses taken without data after a wait",
               test_name, tb.u_mem.w_beats_before_aw, tb.u_mem.aw_after_w_releases);
      check(tb.u_mem.aw_after_w_releases == 0,
            $sformatf("the master held write data until the address was taken (%0d waits of %0d cycles)",
                      tb.u_mem.aw_after_w_releases, DMA_CASE_WAIT));
      check(tb.u_mem.w_beats_before_aw > 0, "case not reached: no write beat taken ahead of its address");
      clear_dma_knobs();
    endtask

    // ------------------------------------------------------------------
    // Errors taken while an address waits for ready, on bursts high in the address space

    bit pending_stop;

    // Hold the read address channel once the failing burst is taken, until 300 cycles after the error
    task hold_reads_over_error();
      while ((tb.u_mem.error_beat_addr != 0) && !pending_stop) @(negedge sys.aclk);
      mem.hold_reads = 1'b1;
      while (!mem.error_seen && !pending_stop) @(negedge sys.aclk);
      for (int i = 0; (i < 300) && !pending_stop; i++) @(negedge sys.aclk);
      mem.hold_reads = 1'b0;
    endtask

    // Hold the write address and data channels once the failing burst has sent its data, until 300 cycles
    // after the error
    task hold_writes_over_error(input int burst);
      while (((mem.write_bursts - mem.open_write_bursts) < burst) && !pending_stop) @(negedge sys.aclk);
      tb.u_mem.hold_write_addresses = 1'b1;
      tb.u_mem.hold_write_data = 1'b1;
      while (!mem.error_seen && !pending_stop) @(negedge sys.aclk);
      for (int i = 0; (i < 300) && !pending_stop; i++) @(negedge sys.aclk);
      tb.u_mem.hold_write_addresses = 1'b0;
      tb.u_mem.hold_write_data = 1'b0;
    endtask

    task test_error_requests_pending();
      job_t job;
      job_ctx ctx;
      longint unsigned target;
      int burst;

      // A read error on a burst of frame B across 2^39 while a read address waits
      set_stage("read error with a read address waiting", 0);
      clear_dma_knobs();
      job = default_job();
      job.samples = 512;
      job.lines = 16;
      job.stride = 512 * SAMPLE_BYTES + 2 * pick(1, 20);
      place_frames_at(job, 0, 40'h7F_FFFF_F000, 128 + (BMODE ? 5 : 6), 4096 - 6 * job.stride + (BMODE ? 9 : 4));
      speckle(job, 800, 200, -8000, 30);
      set_level(job, 0, 16, 1, 0, 8, 1);
      inner_grid(job, 48, 8);
      place_result(job);
      mem.random_traffic(1);
      mem.b_delay_min = 10;
      mem.b_delay_max = 40;
      mem.arm_errors();
      mem.error_resp = error_code();
      target = (job.frame_b + 7 * longint'(job.stride) + 200) & ~64'hF;
      tb.u_mem.error_beat_addr = target;
      tb.u_mem.error_waits_for_request = 1'b1;
      pending_stop = 1'b0;
      fork
        hold_reads_over_error();
      join_none
      dma_abort_job(job, 1'b0, ctx);
      pending_stop = 1'b1;
      wait_cycles(2);
      $display("  error at %h taken with %s, ERR_ADDR bits 39:32 %h", mem.error_addr,
               tb.u_mem.error_ar_pending ? "a read address waiting" : "no read address waiting", mem.error_addr[39:32]);
      check(tb.u_mem.error_ar_pending, "case not reached: no read address waited when the read error was taken");
      check(mem.error_addr[39:32] == 8'h7F || mem.error_addr[39:32] == 8'h80,
            $sformatf("case not reached: failing burst at %h, not in frame B", mem.error_addr));
      clear_dma_knobs();
      follow_up_job();

      // A write error on the records across 2^34 while a write address and its data wait
      set_stage("write error with a write address waiting", 0);
      clear_dma_knobs();
      job = dma_error_shape();
      place_result_at(job, 40'h04_0000_0000 - 8 * 101);
      mem.random_traffic(1);
      mem.b_delay_min = 10;
      mem.b_delay_max = 40;
      mem.arm_errors();
      mem.error_resp = error_code();
      burst = pick(3, 6);
      mem.error_write_burst = burst;
      tb.u_mem.error_waits_for_request = 1'b1;
      pending_stop = 1'b0;
      fork
        hold_writes_over_error(burst);
      join_none
      dma_abort_job(job, 1'b1, ctx);
      pending_stop = 1'b1;
      wait_cycles(2);
      $display("  error at %h taken with %s", mem.error_addr,
               tb.u_mem.error_aw_pending ? "a write address waiting" : "no write address waiting");
      check(tb.u_mem.error_aw_pending, "case not reached: no write address waited when the write error was taken");
      if (mem.error_seen) check_error_image(ctx);
      clear_dma_knobs();
      follow_up_job();
    endtask

    // ------------------------------------------------------------------
    // A read error and a write error taken in the same cycle

    bit pins_watch_on;
    longint pins_read_error_cycle;
    longint pins_write_error_cycle;

    // Note the cycle of the first failing read beat and write response that the master takes
    task watch_error_pins();
      pins_read_error_cycle = 0;
      pins_write_error_cycle = 0;
      while (pins_watch_on) begin
        @(negedge sys.aclk);
        if ((pins_read_error_cycle == 0) && tb.m_axi_rvalid && tb.m_axi_rready &&
            (tb.m_axi_rresp != RESP_OKAY)) begin
          pins_read_error_cycle = sys.cycle;
        end
        if ((pins_write_error_cycle == 0) && tb.m_axi_bvalid && tb.m_axi_bready &&
            (tb.m_axi_bresp != RESP_OKAY)) begin
          pins_write_error_cycle = sys.cycle;
        end
      end
    endtask

    task errors_same_cycle_case(input int write_burst);
      job_t job;
      job_ctx failing;
      job_ctx queued;
      job_ctx batch[$];
      logic [1:0] read_code;
      logic [1:0] write_code;
      logic [31:0] completion;
      logic [31:0] err_lo;
      logic [31:0] err_hi;
      logic [31:0] data;
      logic [31:0] irq_status;
      int read_bursts;
      int write_bursts;
      int strobe_beats;
      int zero_beats;

      // Arm the memory with a different code on each channel
      set_stage($sformatf("read and write errors in one cycle, write burst %0d", write_burst), 0);
      clear_dma_knobs();
      job = dma_error_shape();
      mem.random_traffic(1);
      mem.b_delay_min = 10;
      mem.b_delay_max = 40;
      mem.arm_errors();
      read_code = error_code();
      write_code = (read_code == RESP_SLVERR) ? RESP_DECERR : RESP_SLVERR;
      mem.error_resp = write_code;
      mem.error_write_burst = write_burst;
      tb.u_mem.error_pair_read_resp = read_code;
      tb.u_mem.error_pair = 1'b1;
      mem.watch_lo = job.result;
      mem.watch_hi = job.result + 8 * longint'(job.nz * job.nx);
      $display("%s: record burst %0d answers %s, and the read beat given in its cycle %s", test_name, write_burst,
               resp_name(write_code), resp_name(read_code));

      // The failing job and one queued behind it
      failing = new_job(job);
      failing.expect_abort = 1'b1;
      submit_ok(failing);
      job.tag = next_tag++;
      place_result(job);
      queued = new_job(job);
      submit_ok(queued);
      pins_watch_on = 1'b1;
      fork
        watch_error_pins();
      join_none
      wait_jobs(budget(job));
      pins_watch_on = 1'b0;
      mem.disarm_errors();
      tb.u_mem.error_pair = 1'b0;

      // Both errors met in one cycle, at the pins and in the memory
      $display("  at the pins the read error came in cycle %0d and the write error in cycle %0d", pins_read_error_cycle,
               pins_write_error_cycle);
      check(mem.error_seen, "case not reached: the master took no error response");
      if (!mem.error_seen) return;
      check((pins_read_error_cycle != 0) && (pins_read_error_cycle == pins_write_error_cycle),
            $sformatf("case not reached: read error in cycle %0d, write error in cycle %0d", pins_read_error_cycle,
                      pins_write_error_cycle));
      check((tb.u_mem.errors_met_cycle != 0) && (tb.u_mem.errors_met_cycle == mem.error_cycle),
            "case not reached: the first error the memory gave was not a read and a write error in one cycle");
      if (tb.u_mem.errors_met_cycle != 0) $display("  case reached: a read error and a write error in one cycle");

      // The completion reports the read error
      check(failing.aborted, "job with a read and a write error did not abort");
      reg_read(`ILL_REG_COMPLETION, completion);
      reg_read(`ILL_REG_ERR_ADDR_LO, err_lo);
      reg_read(`ILL_REG_ERR_ADDR_HI, err_hi);
      $display("  COMPLETION outcome %0d, %s on a %s, ERR_ADDR %h, read burst at %h, write burst at %h",
               completion[17:16], resp_name(completion[19:18]), completion[20] ? "write" : "read",
               {err_hi[7:0], err_lo}, tb.u_mem.errors_met_read_addr, tb.u_mem.errors_met_write_addr);
      check(completion[15:0] == 16'(failing.job.tag), $sformatf("COMPLETION tag %0d, expected %0d", completion[15:0],
                                                              failing.job.tag));
      check(completion[17:16] == `ILL_OUTCOME_ABORTED, $sformatf("COMPLETION outcome %0d, expected 2",
                                                               completion[17:16]));
      check(completion[19:18] == read_code, $sformatf("COMPLETION response %s, the read error's is %s",
                                                      resp_name(completion[19:18]), resp_name(read_code)));
      check(completion[20] == 1'b0, "COMPLETION reports the write direction, not the read error's");
      check({err_hi[7:0], err_lo} == 40'(tb.u_mem.errors_met_read_addr),
            $sformatf("ERR_ADDR %h, the failing read burst is at %h", {err_hi[7:0], err_lo},
                      tb.u_mem.errors_met_read_addr));

      // Nothing written after the error
      strobe_beats = 0;
      zero_beats = 0;
      for (int i = mem.error_log_index; i < mem.write_log.size(); i++) begin
        if (mem.write_log[i].presented > mem.error_cycle) begin
          if (mem.write_log[i].strb != 16'd0) strobe_beats++;
          else zero_beats++;
        end
      end
      $display("  %0d write beats presented after the error, all with no strobe", zero_beats);
      check(strobe_beats == 0, $sformatf("%0d write beats presented after the error carry strobes", strobe_beats));

      // The queue halts with the next job waiting, and no traffic starts
      reg_read(`ILL_REG_STATUS, data);
      check(data[1] == 1'b1, "STATUS not halted after the abort");
      check(data[0] == 1'b0, "STATUS busy while halted");
      check(data[7:4] == 1, $sformatf("STATUS queue %0d while halted, expected 1", data[7:4]));
      reg_read(`ILL_REG_IRQ_STATUS, irq_status);
      irq_seen |= irq_status;
      check(irq_seen[1], "abort cause not set after COMPLETION showed the abort");
      if (irq_status[3:0] != 0) reg_write(`ILL_REG_IRQ_STATUS, irq_status);
      read_bursts = mem.read_bursts;
      write_bursts = mem.write_bursts;
      wait_cycles(2000);
      check((mem.read_bursts == read_bursts) && (mem.write_bursts == write_bursts), "bursts issued while halted");

      // RESUME runs the queued job
      clear_dma_knobs();
      mem.arm_errors();
      reg_write(`ILL_REG_CTRL, 32'h1);
      reg_read(`ILL_REG_STATUS, data);
      check(data[1] == 1'b0, "RESUME left the halt set");
      batch.push_back(queued);
      wait_all(batch);
      check(queued.done, "the job queued behind the abort did not complete after RESUME");
    endtask

    task test_errors_same_cycle();
      errors_same_cycle_case(1);
      errors_same_cycle_case(pick(2, 5));
    endtask

    task run_dma_test(output bit found);
      found = 1'b1;
      case (test_name)
        "read_error_beat": test_read_error_beat();
        "error_response_kinds": test_error_response_kinds();
        "dma_alignment_pages": test_dma_alignment_pages();
        "stall_channels_long": test_stall_channels_long();
        "error_requests_pending": test_error_requests_pending();
        "errors_same_cycle": test_errors_same_cycle();
        default: found = 1'b0;
      endcase
    endtask
