// Error and abort tests

    // An error in mid-job: the job aborts, then a following job must run clean
    task error_job(input bit write_error, input bit range_error, input int burst, input int w_hold,
                             output job_ctx ctx);
      job_t job;
      job = speckle_job(512, 16, 800, 200);
      set_level(job, 0, 16, 1, 0, 8, 1);
      inner_grid(job, 48, 8);
      place_result(job);
      mem.random_traffic(1);
      mem.b_delay_min = write_error ? 80 : 10;
      mem.b_delay_max = write_error ? 300 : 40;
      mem.arm_errors();
      mem.error_resp = ($urandom_range(0, 1) == 0) ? RESP_SLVERR : RESP_DECERR;
      mem.error_w_hold = w_hold;
      if (burst < 0) begin
        mem.error_read_on_open_write = 1'b1;
        mem.w_ready_percent = 15;
        mem.read_latency_min = 60;
        mem.read_latency_max = 200;
      end else if (range_error) begin
        mem.error_range_read = 1'b1;
        mem.error_range_lo = job.frame_b + longint'(job.stride) * 9;
        mem.error_range_hi = mem.error_range_lo + 64;
      end else if (write_error) begin
        mem.error_write_burst = burst;
      end else begin
        mem.error_read_burst = burst;
      end
      mem.watch_lo = job.result;
      mem.watch_hi = job.result + 8 * longint'(job.nz * job.nx);
      ctx = new_job(job);
      ctx.expect_abort = 1'b1;
      submit_ok(ctx);
      wait_jobs(budget(job));
      mem.disarm_errors();
      if (!mem.error_seen) return;
      check(ctx.aborted, "job with an error response did not abort");
      reg_expect(`ILL_REG_STATUS, 32'h3, 32'h2, "STATUS halted and idle after the abort");
      check(irq_seen[1], "abort cause not seen after the abort");
    endtask

    task follow_up_job();
      job_t job;
      mem.arm_errors();
      mem.random_traffic(1);
      reg_write(`ILL_REG_CTRL, 32'h1);
      job = speckle_job(256, 10, -400, 100);
      inner_grid(job, 12, 5);
      place_result(job);
      run_job(job);
    endtask

    task test_read_error();
      job_ctx ctx;
      error_job(1'b0, 1'b0, 12, 0, ctx);
      follow_up_job();
      error_job(1'b0, 1'b0, 1, 0, ctx);
      follow_up_job();

      // The read error comes while a record burst is part-sent
      error_job(1'b0, 1'b0, -1, 0, ctx);
      if (mem.error_seen) begin
        check(mem.error_owed_beats > 0, "read error came with no write beat owed");
        $display("  case reached: read error with a write burst part-sent");
      end else if (mem.reads_during_writes == 0) begin
        $display("  note: case not reachable, the master never read while a write burst was open");
      end else begin
        check(1'b0, "case not reached: read error with a write burst part-sent");
      end
      follow_up_job();
    endtask

    task test_write_error();
      job_ctx ctx;
      error_job(1'b1, 1'b0, 3, 0, ctx);
      case_reached(mem.error_owed_beats > 0, "write error with a later burst part-sent");
      follow_up_job();
      error_job(1'b1, 1'b0, 1, 0, ctx);
      follow_up_job();
    endtask

    // The error comes while a write beat is presented and held
    task test_write_error_presented();
      job_ctx ctx;
      bit reached;
      reached = 1'b0;
      for (int attempt = 0; attempt < 4 && !reached; attempt++) begin
        error_job(1'b1, 1'b0, 2 + attempt, 30, ctx);
        reached = mem.error_beat_presented;
        follow_up_job();
      end
      case_reached(reached, "write beat presented when the error came");
    endtask

    task test_error_range();
      job_ctx ctx;
      error_job(1'b0, 1'b1, 0, 0, ctx);
      follow_up_job();
    endtask
