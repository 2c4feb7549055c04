// Error and abort tests

    // Memory state just before the first error
    bit error_watch_on = 1'b0;
    bit error_part_sent = 1'b0;

    // Sample on the falling edge, away from the memory's updates
    task watch_error_state();
      bit part_sent;
      part_sent = 1'b0;
      error_part_sent = 1'b0;
      while (error_watch_on) begin
        @(negedge sys.aclk);
        if (mem.error_seen) begin
          error_part_sent = part_sent;
          return;
        end
        part_sent = mem.write_part_sent;
      end
    endtask

    // An error in mid-job: the job must abort, report the error and raise the abort cause
    task error_job(input bit write_error, input bit range_error, input int burst, input int w_hold,
                             output job_ctx ctx);
      job_t job;
      logic [31:0] irq_status;
      job = speckle_job(512, 16, 800, 200);
      set_level(job, 0, 16, 1, 0, 8, 1);
      inner_grid(job, 48, 8);
      place_result(job);

      // Arm the memory
      mem.random_traffic(1);
      mem.b_delay_min = write_error ? 80 : 10;
      mem.b_delay_max = write_error ? 300 : 40;
      mem.arm_errors();
      mem.error_resp = ($urandom_range(0, 1) == 0) ? RESP_SLVERR : RESP_DECERR;
      mem.error_w_hold = w_hold;
      if (burst < 0) begin
        mem.error_read_on_open_write = 1'b1;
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

      // Run the job to its abort
      ctx = new_job(job);
      ctx.expect_abort = 1'b1;
      submit_ok(ctx);
      error_watch_on = 1'b1;
      fork
        watch_error_state();
      join_none
      wait_jobs(budget(job));
      error_watch_on = 1'b0;
      mem.disarm_errors();

      // Check the report of the abort
      check(mem.error_seen, "case not reached: the master took no error response");
      if (!mem.error_seen) return;
      check(mem.error_write == write_error, $sformatf("the error came on the %s channel",
                                                      mem.error_write ? "write" : "read"));
      check(ctx.aborted, "job with an error response did not abort");
      reg_expect(`ILL_REG_STATUS, 32'h3, 32'h2, "STATUS halted and idle after the abort");

      // Read the cause only once COMPLETION has shown the abort, because both are set by it and the cause stays
      // set until cleared. A read of IRQ_STATUS ahead of COMPLETION can miss it.
      reg_read(`ILL_REG_IRQ_STATUS, irq_status);
      irq_seen |= irq_status;
      check(irq_seen[1], "abort cause not set after COMPLETION showed the abort");
      if (irq_status[1]) begin
        check(sys.irq === 1'b1, "irq low with the abort cause set and enabled");
        reg_write(`ILL_REG_IRQ_STATUS, irq_status);
      end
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

    // Records before the error as the model gives them, and no byte changed after it
    function void check_error_image(input job_ctx ctx);
      byte unsigned allowed[longint unsigned];
      longint unsigned copy;
      longint unsigned word;
      longint unsigned addr;
      int written;
      int wrong;
      int changed;
      int zero_beats;
      int strobe_beats;
      check(mem.watch_copy.size() == 8 * ctx.count, $sformatf("memory copy at the error holds %0d bytes, expected %0d",
                                                              mem.watch_copy.size(), 8 * ctx.count));
      if (mem.watch_copy.size() != 8 * ctx.count) return;

      // Allow the bytes of beats presented by the error cycle
      zero_beats = 0;
      strobe_beats = 0;
      for (int i = mem.error_log_index; i < mem.write_log.size(); i++) begin
        if (mem.write_log[i].presented <= mem.error_cycle) begin
          if (mem.write_log[i].committed) begin
            for (int b = 0; b < 16; b++) begin
              if (mem.write_log[i].strb[b]) allowed[mem.write_log[i].addr+longint'(b)] = 1;
            end
          end
        end else if (mem.write_log[i].strb == 16'd0) begin
          zero_beats++;
        end else begin
          strobe_beats++;
        end
      end

      // Compare the copy with the model, and memory now with the copy
      written = 0;
      wrong = 0;
      changed = 0;
      for (int k = 0; k < ctx.count; k++) begin
        addr = ctx.job.result + 8 * longint'(k);
        for (int b = 0; b < 8; b++) copy[8*b+:8] = mem.watch_copy[8*k+b];
        if (copy == ctx.expected[k]) begin
          written++;
        end else if (copy != RESULT_FILL) begin
          wrong++;
          if (wrong <= REPORT_LIMIT) $display("  record %0d at the error: %s", k, rec_text(copy));
        end
        word = ste_mem_read64(addr);
        for (int b = 0; b < 8; b++) begin
          if (allowed.exists(addr + longint'(b))) begin
            if (word[8*b+:8] != ctx.expected[k][8*b+:8]) changed++;
          end else if (word[8*b+:8] != copy[8*b+:8]) begin
            changed++;
          end
        end
      end
      $display("  tag %0d: %0d records in memory at the error, %0d bytes from beats presented by then, %0d owed beats sent after it with no strobe",
               ctx.job.tag, written, allowed.num(), zero_beats);
      check(wrong == 0, $sformatf("tag %0d: %0d records at the error are neither the model's nor untouched", ctx.job.tag,
                                  wrong));
      check(written > 0, "case not reached: no record written before the error");
      check(changed == 0, $sformatf("tag %0d: %0d bytes changed after the error other than by presented beats",
                                    ctx.job.tag, changed));
      check(strobe_beats == 0, $sformatf("tag %0d: %0d beats presented after the error carry strobes", ctx.job.tag,
                                         strobe_beats));
      check(zero_beats > 0, "case not reached: no owed beat was sent after the error");
    endfunction

    task test_read_error();
      job_ctx ctx;
      error_job(1'b0, 1'b0, 12, 0, ctx);
      follow_up_job();
      error_job(1'b0, 1'b0, 1, 0, ctx);
      follow_up_job();

      // The read error comes while a record burst is part-sent and its write data held
      error_job(1'b0, 1'b0, -1, 0, ctx);
      check(error_part_sent && (mem.error_owed_beats > 0),
            $sformatf("case not reached: read error with a write burst part-sent (%0d beats owed)",
                      mem.error_owed_beats));
      if (error_part_sent) $display("  case reached: read error with a write burst part-sent");
      if (mem.error_seen) check_error_image(ctx);
      follow_up_job();
    endtask

    task test_write_error();
      job_ctx ctx;
      error_job(1'b1, 1'b0, 3, 0, ctx);
      follow_up_job();
      error_job(1'b1, 1'b0, 1, 0, ctx);
      follow_up_job();
    endtask

    // The error response waits until a later burst is part-sent and owes beats
    task test_write_error_owed();
      job_ctx ctx;
      error_job(1'b1, 1'b0, 2, 1, ctx);
      check(error_part_sent && (mem.error_owed_beats > 0),
            $sformatf("case not reached: write error with a later burst part-sent (%0d beats owed)",
                      mem.error_owed_beats));
      if (error_part_sent) begin
        $display("  case reached: write error with a later burst part-sent, %0d beats owed", mem.error_owed_beats);
      end
      if (mem.error_seen) check_error_image(ctx);
      follow_up_job();
    endtask

    // The error comes while a write beat is presented and held
    task test_write_error_presented();
      job_ctx ctx;
      error_job(1'b1, 1'b0, 2, 30, ctx);
      check(mem.error_beat_presented, "case not reached: write beat presented when the error came");
      if (mem.error_beat_presented) $display("  case reached: write beat presented when the error came");
      if (mem.error_seen) check_error_image(ctx);
      follow_up_job();
    endtask

    task test_error_range();
      job_ctx ctx;
      error_job(1'b0, 1'b1, 0, 0, ctx);
      follow_up_job();
    endtask

    // Run a test of this file by name
    task run_error_test(output bit found);
      found = 1'b1;
      case (test_name)
        "write_error_owed": test_write_error_owed();
        default: found = 1'b0;
      endcase
    endtask
