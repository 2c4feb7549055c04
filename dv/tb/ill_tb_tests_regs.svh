    // Register slave tests

    // Job register offsets and the fields each one keeps
    localparam int JOB_REGS = 21;
    localparam logic [11:0] JOB_OFFSETS[JOB_REGS] = '{
        12'h100, 12'h104, 12'h108, 12'h10C, 12'h110, 12'h114, 12'h118, 12'h11C, 12'h120, 12'h124, 12'h128,
        12'h12C, 12'h130, 12'h134, 12'h138, 12'h140, 12'h144, 12'h150, 12'h154, 12'h160, 12'h164};
    localparam logic [31:0] JOB_MASKS[JOB_REGS] = '{
        32'hFFFF_FFFF, 32'hFF, 32'hFFFF_FFFF, 32'hFF, 32'h00FF_FFFF, 32'h03FF_3FFF, 32'h01FF_3FFF,
        32'h01FF_3FFF, 32'h01FF_01FF, 32'h103, 32'hFFFF_001F, 32'h1FF, 32'hFFFF_FFFF, 32'hFF, 32'hFFFF,
        32'h030F_01FF, 32'h000F_007F, 32'h030F_01FF, 32'h000F_007F, 32'h030F_01FF, 32'h000F_007F};

    // Interrupt line, one sample per clock edge while tracing
    bit irq_trace_on = 1'b0;
    longint irq_trace_edge[$];
    bit irq_trace_value[$];

    task trace_irq();
      forever begin
        @(posedge sys.aclk);
        if (irq_trace_on) begin
          irq_trace_edge.push_back(axil.clock);
          irq_trace_value.push_back(sys.irq);
        end
      end
    endtask

    function bit is_listed(input logic [11:0] offset);
      if (offset <= 12'h040) return 1'b1;
      foreach (JOB_OFFSETS[i]) if (JOB_OFFSETS[i] == offset) return 1'b1;
      return 1'b0;
    endfunction

    function logic [31:0] job_mask(input logic [11:0] offset);
      foreach (JOB_OFFSETS[i]) if (JOB_OFFSETS[i] == offset) return JOB_MASKS[i];
      return 32'h0;
    endfunction

    // One write placed by the test, its response taken after hold cycles of bvalid
    task scripted_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb, input int aw_delay,
                        input int w_delay, input int hold, output longint accepted, output longint answered);
      logic [1:0] resp;
      axil.write_offer(addr, data, strb, aw_delay, w_delay, accepted);
      axil.write_answer(hold, resp, answered);
      check(resp === 2'b00, $sformatf("write of 0x%03h answered %b", addr, resp));
    endtask

    task scripted_read(input logic [11:0] addr, input int delay, input int hold, output logic [31:0] data,
                       output longint accepted, output longint answered);
      logic [1:0] resp;
      axil.read_offer(addr, delay, accepted);
      axil.read_answer(hold, data, resp, answered);
      check(resp === 2'b00, $sformatf("read of 0x%03h answered %b", addr, resp));
    endtask

    task strobed_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb);
      logic [1:0] resp;
      bit ok;
      axil.write_strobed(addr, data, strb, 1'b0, resp, ok);
      check(ok, $sformatf("write of 0x%03h with strobes %b dropped", addr, strb));
    endtask

    // Book a submit whose SUBMIT write the test has made, as submit does
    task book_submit(input job_ctx ctx, input int expected_code);
      logic [31:0] code;
      logic [31:0] status;
      int count;
      reg_read(`ILL_REG_SUBMIT, code);
      reg_read(`ILL_REG_STATUS, status);
      ctx.code = int'(code[3:0]);
      $display("[%0d] %s: submit %s -> code %0d", sys.cycle, test_name, job_text(ctx.job), ctx.code);
      check(code[3:0] == 4'(expected_code), $sformatf("SUBMIT code %0d, expected %0d", code[3:0], expected_code));
      check(status[11:8] == code[3:0], $sformatf("STATUS entry code %0d against SUBMIT %0d", status[11:8], code[3:0]));
      all_jobs.push_back(ctx);
      if (code[3:0] != 0) return;
      count = ste_model_run(ctx.regs, BMODE);
      ctx.count = (count < 0) ? 0 : count;
      ctx.expected = new[ctx.count];
      ctx.centre_a = new[ctx.count];
      ctx.centre_l = new[ctx.count];
      ctx.searched = new[ctx.count];
      ctx.byte_writes = new[ctx.count * RECORD_BYTES];
      for (int k = 0; k < ctx.count; k++) ctx.expected[k] = ste_model_record(k);
      model_invariants(ctx);
      active.push_back(ctx);
    endtask

    // Stage a job and submit it with the given write strobes
    task submit_strobed(input job_ctx ctx, input logic [3:0] strb, input int expected_code);
      int model_code;
      job_regs(ctx.job, ctx.regs);
      stage_job(ctx.job);
      model_code = ste_model_entry(ctx.regs, BMODE, active.size());
      check(model_code == expected_code, $sformatf("model gives entry code %0d, the test expects %0d", model_code,
                                                   expected_code));
      ctx.submit_cycle = sys.cycle;
      strobed_write(`ILL_REG_SUBMIT, 32'h1, strb);
      book_submit(ctx, expected_code);
    endtask

    // A job of a few kernels on random frames
    function job_t tiny_job(input int nz, input int nx);
      job_t job;
      job = default_job();
      job.samples = 128;
      job.lines = 8;
      place_frames(job, 0, 0);
      void'(ste_mem_fill_pattern(PATTERN_RANDOM, int'($urandom), BMODE, job.frame_a, job.stride, job.samples,
                                 job.lines, 0, 0, 0));
      void'(ste_mem_fill_pattern(PATTERN_RANDOM, int'($urandom), BMODE, job.frame_b, job.stride, job.samples,
                                 job.lines, 0, 0, 0));
      set_level(job, 0, 16, 3, 0, 6, 1);
      set_grid(job, 20, 12, nz, 1, 2, nx);
      job.window = 3;
      place_result(job);
      return job;
    endfunction

    // ------------------------------------------------------------------
    // AXI4-Lite handshakes: address and data apart, held responses, same-cycle read and write

    task test_axil_handshakes();
      logic [31:0] data;
      logic [31:0] old_value;
      logic [31:0] new_value;
      logic [31:0] values[3];
      logic [11:0] addrs[3];
      longint accepted[3];
      longint answered[3];
      longint read_accepted;
      longint read_answered;
      longint write_accepted;
      longint write_answered;
      int gaps[8] = '{0, 1, 2, 3, 5, 9, 17, 40};
      int aw_first;
      int w_first;
      int same_cycle;
      int read_first;
      int write_first;
      int index;
      job_t job;
      job_ctx ctx;

      axil.check_one_at_a_time = 1'b1;

      // Address and data apart, in either order, with gaps
      set_stage("address and data in different cycles", 50000);
      aw_first = 0;
      w_first = 0;
      for (int i = 0; i < 32; i++) begin
        int aw_delay;
        int w_delay;
        index = $urandom_range(0, JOB_REGS - 1);
        new_value = $urandom;
        if (i % 2 == 0) begin
          aw_delay = 0;
          w_delay = gaps[(i/2)%8] + 1;
          aw_first++;
        end else begin
          aw_delay = gaps[(i/2)%8] + 1;
          w_delay = 0;
          w_first++;
        end
        scripted_write(JOB_OFFSETS[index], new_value, 4'hF, aw_delay, w_delay, $urandom_range(0, 3), write_accepted,
                       write_answered);
        scripted_read(JOB_OFFSETS[index], 0, $urandom_range(0, 3), data, read_accepted, read_answered);
        check((data & JOB_MASKS[index]) == (new_value & JOB_MASKS[index]),
              $sformatf("0x%03h reads %h after a write of %h with address %0d and data %0d cycles late",
                        JOB_OFFSETS[index], data, new_value, aw_delay, w_delay));
      end
      $display("[%0d] %s: %0d writes with the address first and %0d with the data first, gaps up to %0d cycles",
               sys.cycle, test_name, aw_first, w_first, gaps[7] + 1);

      // Writes back to back behind a held response
      set_stage("writes behind a held write response", 50000);
      addrs = '{`ILL_REG_FRAME_A_LO, `ILL_REG_STRIDE, `ILL_REG_TAG};
      foreach (gaps[g]) begin
        int hold;
        hold = (g == 0) ? 1 : 8 * g + $urandom_range(0, 7);
        foreach (values[k]) values[k] = $urandom;
        fork
          begin
            for (int k = 0; k < 3; k++) axil.write_offer(addrs[k], values[k], 4'hF, 0, 0, accepted[k]);
          end
          begin
            logic [1:0] resp;
            for (int k = 0; k < 3; k++) begin
              axil.write_answer(hold, resp, answered[k]);
              check(resp === 2'b00, $sformatf("held write %0d answered %b", k, resp));
            end
          end
        join
        for (int k = 1; k < 3; k++) begin
          check(accepted[k] >= answered[k-1],
                $sformatf("write %0d taken at edge %0d before write %0d was answered at edge %0d (bready held %0d cycles)",
                          k, accepted[k], k - 1, answered[k-1], hold));
        end
        for (int k = 0; k < 3; k++) begin
          reg_expect(addrs[k], job_mask(addrs[k]), values[k], $sformatf("0x%03h after writes behind a held response",
                                                                       addrs[k]));
        end
      end

      // A read held while its register is written, and a second read behind it
      set_stage("reads with rready held", 50000);
      for (int round = 0; round < 4; round++) begin
        logic [31:0] second;
        longint second_accepted;
        longint second_answered;
        int hold;
        hold = 20 + 40 * round;
        old_value = $urandom & 32'hFFFF;
        new_value = old_value ^ 32'h5A5A;
        reg_write(`ILL_REG_TAG, old_value);
        reg_write(`ILL_REG_STRAIN, new_value);
        fork
          begin
            axil.read_offer(`ILL_REG_TAG, 0, read_accepted);
            axil.read_offer(`ILL_REG_STRAIN, 0, second_accepted);
          end
          begin
            logic [1:0] resp;
            axil.read_answer(hold, data, resp, read_answered);
            axil.read_answer(0, second, resp, second_answered);
          end
          begin
            wait_cycles(3);
            reg_write(`ILL_REG_TAG, new_value);
          end
        join
        check(data[15:0] == old_value[15:0], $sformatf("TAG read held %0d cycles returned %h, the value at the read was %h",
                                                       hold, data, old_value));
        check((second & 32'hFFFF_001F) == (new_value & 32'hFFFF_001F),
              $sformatf("read behind a held read returned %h, expected %h", second, new_value));
        check(second_accepted >= read_answered,
              $sformatf("second read taken at edge %0d before the first was answered at %0d", second_accepted,
                        read_answered));
      end

      // JOB_CYCLES held on the read channel while it counts
      set_stage("counter read held during a job", 200000);
      mem.hold_reads = 1'b1;
      job = tiny_job(3, 2);
      ctx = new_job(job);
      submit_ok(ctx);
      wait_cycles(50);
      scripted_read(`ILL_REG_JOB_CYCLES, 0, 300, old_value, read_accepted, read_answered);
      reg_read(`ILL_REG_JOB_CYCLES, new_value);
      check(new_value > old_value + 250, $sformatf("JOB_CYCLES %0d after a read held 300 cycles that gave %0d",
                                                  new_value, old_value));
      mem.hold_reads = 1'b0;
      wait_jobs(budget(job));

      // A read and a write of one register taken in the same cycle
      set_stage("read and write in the same cycle", 100000);
      same_cycle = 0;
      read_first = 0;
      write_first = 0;
      for (int i = 0; i < 24; i++) begin
        logic [11:0] addr;
        logic [31:0] mask;
        int kind;
        kind = i % 3;
        if (kind == 0) begin
          addr = `ILL_REG_TAG;
          mask = 32'hFFFF;
          old_value = $urandom;
          new_value = ~old_value;
          reg_write(addr, old_value);
        end else if (kind == 1) begin
          addr = `ILL_REG_IRQ_ENABLE;
          mask = 32'hF;
          old_value = 32'h3;
          new_value = 32'hC;
          reg_write(addr, old_value);
        end else begin
          // A pending reject cause cleared by the write
          job = tiny_job(2, 2);
          job.levels = 0;
          ctx = new_job(job);
          submit(ctx, `ILL_ENTRY_LEVEL_COUNT);
          addr = `ILL_REG_IRQ_STATUS;
          mask = 32'h4;
          old_value = 32'h4;
          new_value = 32'h0;
        end
        fork
          axil.write_offer(addr, (kind == 2) ? 32'h4 : new_value, 4'hF, 0, 0, write_accepted);
          axil.read_offer(addr, (i / 3) % 3, read_accepted);
        join
        fork
          begin
            logic [1:0] resp;
            axil.write_answer(0, resp, write_answered);
          end
          begin
            logic [1:0] resp;
            axil.read_answer(0, data, resp, read_answered);
          end
        join
        if (read_accepted == write_accepted) begin
          same_cycle++;
          check((data & mask) == (old_value & mask),
                $sformatf("read of 0x%03h taken with its write in edge %0d returned %h, the value before the write is %h",
                          addr, read_accepted, data & mask, old_value & mask));
        end else if (read_accepted < write_accepted) begin
          read_first++;
        end else begin
          write_first++;
          $display("  note: read of 0x%03h taken %0d cycle(s) after its write returned %h (before %h, after %h)", addr,
                   read_accepted - write_accepted, data & mask, old_value & mask, new_value & mask);
        end
        reg_expect(addr, mask, new_value, $sformatf("0x%03h after the write beside a read", addr));
      end
      reg_write(`ILL_REG_IRQ_ENABLE, IRQ_DONE_ABORT);
      $display("[%0d] %s: %0d reads taken in the cycle of their write, %0d before it, %0d after it", sys.cycle,
               test_name, same_cycle, read_first, write_first);
      check(same_cycle > 0, "case not reached: no read taken in the same cycle as a write of its register");
      axil.check_one_at_a_time = 1'b0;
    endtask

    // ------------------------------------------------------------------
    // Every offset of the map, unused bits, undecoded address bits and write strobes

    task test_register_map_sweep();
      logic [31:0] data;
      logic [31:0] value;
      logic [3:0] strobes[8] = '{4'h0, 4'h1, 4'h2, 4'h4, 4'h8, 4'h5, 4'hA, 4'hE};
      int unlisted;
      int nonzero;
      job_t job;
      job_ctx ctx;

      axil.gap_max = 0;

      // Unused bits read as zero
      set_stage("unused bits of the job registers", 50000);
      foreach (JOB_OFFSETS[i]) reg_write(JOB_OFFSETS[i], 32'hFFFF_FFFF);
      foreach (JOB_OFFSETS[i]) begin
        reg_expect(JOB_OFFSETS[i], 32'hFFFF_FFFF, JOB_MASKS[i], $sformatf("0x%03h after writing ones", JOB_OFFSETS[i]));
      end
      reg_expect(`ILL_REG_BUILD, 32'hFFFF_FE02, 0, "BUILD unused bits");
      reg_expect(`ILL_REG_SUBMIT, 32'hFFFF_FFF0, 0, "SUBMIT unused bits");
      reg_expect(`ILL_REG_STATUS, 32'hFFFF_F008, 0, "STATUS unused bits");
      reg_expect(`ILL_REG_IRQ_STATUS, 32'hFFFF_FFF0, 0, "IRQ_STATUS unused bits");
      reg_expect(`ILL_REG_COMPLETION, 32'hFFE0_0000, 0, "COMPLETION unused bits");
      reg_expect(`ILL_REG_ERR_ADDR_HI, 32'hFFFF_FF00, 0, "ERR_ADDR_HI unused bits");
      reg_expect(`ILL_REG_VERSION, 32'hFFFF_FFFF, 32'h0100, "VERSION");

      // Every unlisted offset reads zero and ignores writes
      set_stage("every unlisted offset", 400000);
      unlisted = 0;
      nonzero = 0;
      for (int offset = 0; offset < 4096; offset += 4) begin
        if (is_listed(12'(offset))) continue;
        unlisted++;
        strobed_write(12'(offset), 32'hFFFF_FFFF, 4'($urandom));
        reg_read(12'(offset + $urandom_range(0, 3)), data);
        if (data != 0) begin
          nonzero++;
          if (nonzero <= REPORT_LIMIT) $display("  unlisted offset 0x%03h reads %h after writing ones", offset, data);
        end
      end
      check(nonzero == 0, $sformatf("%0d of %0d unlisted offsets read nonzero", nonzero, unlisted));
      foreach (JOB_OFFSETS[i]) begin
        reg_expect(JOB_OFFSETS[i], 32'hFFFF_FFFF, JOB_MASKS[i], $sformatf("0x%03h after the unlisted writes",
                                                                       JOB_OFFSETS[i]));
      end
      reg_expect(`ILL_REG_STATUS, 32'hFFFF_FFFF, 0, "STATUS after the unlisted writes");
      reg_expect(`ILL_REG_IRQ_STATUS, 32'hFFFF_FFFF, 0, "IRQ_STATUS after the unlisted writes");
      reg_expect(`ILL_REG_IRQ_ENABLE, 32'hFFFF_FFFF, IRQ_DONE_ABORT, "IRQ_ENABLE after the unlisted writes");
      reg_expect(`ILL_REG_DONE_COUNT, 32'hFFFF_FFFF, 0, "DONE_COUNT after the unlisted writes");
      $display("[%0d] %s: %0d unlisted offsets written and read", sys.cycle, test_name, unlisted);

      // Address bits 1:0 are not decoded
      set_stage("undecoded address bits", 50000);
      foreach (JOB_OFFSETS[i]) begin
        value = $urandom;
        reg_write(JOB_OFFSETS[i] + 12'($urandom_range(1, 3)), value);
        reg_expect(JOB_OFFSETS[i] + 12'($urandom_range(0, 3)), JOB_MASKS[i], value,
                   $sformatf("0x%03h written and read at unaligned addresses", JOB_OFFSETS[i]));
      end
      for (int b = 1; b < 4; b++) reg_expect(12'(b), 32'hFFFF_FFFF, `ILL_ID_VALUE, $sformatf("ID read at 0x%03h", b));
      reg_write(`ILL_REG_IRQ_ENABLE + 12'h3, 32'hF);
      reg_expect(`ILL_REG_IRQ_ENABLE, 32'hFFFF_FFFF, 32'hF, "IRQ_ENABLE written at 0x01B");
      reg_write(`ILL_REG_IRQ_ENABLE + 12'h2, IRQ_DONE_ABORT);

      // Write strobes are ignored on every writable register
      set_stage("partial write strobes", 100000);
      foreach (JOB_OFFSETS[i]) begin
        foreach (strobes[s]) begin
          value = $urandom;
          strobed_write(JOB_OFFSETS[i], value, strobes[s]);
          reg_expect(JOB_OFFSETS[i], JOB_MASKS[i], value, $sformatf("0x%03h written with strobes %b", JOB_OFFSETS[i],
                                                                   strobes[s]));
        end
      end
      strobed_write(`ILL_REG_IRQ_ENABLE, 32'hF, 4'h0);
      reg_expect(`ILL_REG_IRQ_ENABLE, 32'hF, 32'hF, "IRQ_ENABLE written with strobes 0000");
      strobed_write(`ILL_REG_IRQ_ENABLE, IRQ_DONE_ABORT, 4'hE);
      reg_expect(`ILL_REG_IRQ_ENABLE, 32'hF, IRQ_DONE_ABORT, "IRQ_ENABLE written with strobes 1110");

      // SUBMIT and IRQ_STATUS with partial strobes
      reg_write(`ILL_REG_IRQ_ENABLE, 0);
      job = tiny_job(3, 2);
      job.levels = 0;
      ctx = new_job(job);
      submit_strobed(ctx, 4'h0, `ILL_ENTRY_LEVEL_COUNT);
      reg_expect(`ILL_REG_IRQ_STATUS, 32'hF, 32'h4, "reject cause after a SUBMIT with strobes 0000");
      strobed_write(`ILL_REG_IRQ_STATUS, 32'h4, 4'h0);
      reg_expect(`ILL_REG_IRQ_STATUS, 32'hF, 32'h0, "IRQ_STATUS after a clear with strobes 0000");
      job = tiny_job(3, 2);
      ctx = new_job(job);
      submit_strobed(ctx, 4'hE, 0);
      wait_jobs(budget(job));
      check(ctx.done, "job submitted with strobes 1110 did not complete");
      reg_read(`ILL_REG_IRQ_STATUS, data);
      strobed_write(`ILL_REG_IRQ_STATUS, 32'hF, 4'h8);
      reg_expect(`ILL_REG_IRQ_STATUS, 32'hF, 32'h0, "IRQ_STATUS after a clear with strobes 1000");
      reg_write(`ILL_REG_IRQ_ENABLE, IRQ_DONE_ABORT);

      // Read-only registers after a job
      set_stage("read-only registers after a job", 20000);
      begin
        logic [11:0] ro[$];
        ro = '{`ILL_REG_ID, `ILL_REG_BUILD, `ILL_REG_STATUS, `ILL_REG_COMPLETION, `ILL_REG_DONE_COUNT,
               `ILL_REG_ERR_ADDR_LO, `ILL_REG_ERR_ADDR_HI, `ILL_REG_VERSION, `ILL_REG_JOB_CYCLES,
               `ILL_REG_BUSY_CYCLES, `ILL_REG_LEVEL0_CYCLES, `ILL_REG_LEVEL1_CYCLES, `ILL_REG_LEVEL2_CYCLES};
        foreach (ro[i]) begin
          logic [31:0] previous;
          reg_read(ro[i], previous);
          strobed_write(ro[i], ~previous, 4'($urandom));
          reg_expect(ro[i], 32'hFFFF_FFFF, previous, $sformatf("read-only 0x%03h after a write", ro[i]));
        end
      end
    endtask

    // ------------------------------------------------------------------
    // Interrupt: a clear in the cycle of a new done event, enables, one-cycle irq

    task test_irq_clear_race();
      logic [31:0] data;
      logic [31:0] done_before;
      longint clear_latency;
      int calibrations;
      int collisions;
      int lost;
      int extra;
      int trials;
      int kind_collisions[2] = '{0, 0};
      job_t job;
      job_ctx ctx;

      fork
        trace_irq();
      join_none
      axil.gap_max = 0;
      axil.log_accepts = 1'b1;
      clear_latency = -1;
      calibrations = 0;
      collisions = 0;
      lost = 0;
      extra = 0;
      trials = 32;

      // Enables: a pending cause shows on irq only while enabled
      set_stage("enable and disable a pending cause", 50000);
      reg_write(`ILL_REG_IRQ_ENABLE, 0);
      job = tiny_job(3, 2);
      job.levels = 0;
      ctx = new_job(job);
      submit(ctx, `ILL_ENTRY_LEVEL_COUNT);
      reg_write(`ILL_REG_IRQ_ENABLE, 32'hB);
      wait_cycles(4);
      check(sys.irq === 1'b0, "irq high with only a masked cause pending");
      reg_write(`ILL_REG_IRQ_ENABLE, 32'h4);
      wait_cycles(3);
      check(sys.irq === 1'b1, "irq low 3 cycles after enabling the pending reject cause");
      reg_write(`ILL_REG_IRQ_ENABLE, 32'h0);
      wait_cycles(3);
      check(sys.irq === 1'b0, "irq high 3 cycles after disabling the pending cause");
      reg_expect(`ILL_REG_IRQ_STATUS, 32'hF, 32'h4, "reject cause kept while disabled");
      reg_write(`ILL_REG_IRQ_STATUS, 32'h4);

      // Done events with clears all around them
      for (int t = 0; t < trials; t++) begin
        bit stop;
        int first_fall;
        int rises;
        longint rise_edge;
        longint calibration_write;
        longint clears[$];
        logic [31:0] cause;
        int kind;
        kind = t % 2;
        cause = (kind == 0) ? 32'h1 : 32'h8;
        set_stage($sformatf("clear race %0d on the %s cause", t, (kind == 0) ? "done" : "idle"), 200000);

        // Set the done cause and measure how long a clear takes to reach irq
        if (t == 0) begin
          reg_write(`ILL_REG_IRQ_ENABLE, 0);
          job = tiny_job(2, 1);
          ctx = new_job(job);
          submit(ctx, 0);
          do reg_read(`ILL_REG_DONE_COUNT, data); while (data == done_count_seen);
          collect_and_check();
        end
        reg_write(`ILL_REG_IRQ_ENABLE, cause);
        wait_cycles(3);
        reg_read(`ILL_REG_DONE_COUNT, done_before);
        job = tiny_job(2 + t % 3, 1 + t % 2);
        irq_trace_edge.delete();
        irq_trace_value.delete();
        axil.accept_log.delete();
        axil.accept_addr_log.delete();
        irq_trace_on = 1'b1;
        if (sys.irq === 1'b1) begin
          logic [1:0] resp;
          bit ok;
          axil.write_strobed(`ILL_REG_IRQ_STATUS, cause, 4'hF, 1'b1, resp, ok);
        end else begin
          $display("  trial %0d starts with the done cause clear", t);
        end
        ctx = new_job(job);
        submit(ctx, 0);

        // Clear over and over until the job has completed
        stop = 1'b0;
        axil.ready_percent = 100;
        fork
          begin
            logic [1:0] resp;
            bit ok;
            while (!stop) begin
              axil.write_strobed(`ILL_REG_IRQ_STATUS, cause, 4'hF, 1'b1, resp, ok);
              wait_cycles($urandom_range(0, 2));
            end
          end
          begin
            logic [31:0] count;
            do reg_read(`ILL_REG_DONE_COUNT, count); while (count == done_before);
            wait_cycles(10);
            stop = 1'b1;
          end
        join
        wait_cycles(6);
        irq_trace_on = 1'b0;
        axil.ready_percent = 70;

        // Clears of IRQ_STATUS, by the edge that took them
        foreach (axil.accept_log[i]) begin
          if (axil.accept_addr_log[i] == `ILL_REG_IRQ_STATUS) clears.push_back(axil.accept_log[i]);
        end

        // The first clear takes down the cause left by the last trial
        first_fall = -1;
        calibration_write = -1;
        if ((irq_trace_value.size() > 0) && irq_trace_value[0]) begin
          for (int i = 1; i < irq_trace_value.size(); i++) begin
            if (!irq_trace_value[i]) begin
              first_fall = i;
              break;
            end
          end
          if ((first_fall > 0) && (clears.size() > 0)) begin
            longint latency;
            calibration_write = clears[0];
            latency = irq_trace_edge[first_fall] - clears[0];
            calibrations++;
            if (clear_latency < 0) clear_latency = latency;
            check(latency == clear_latency, $sformatf("clear reached irq %0d edges after its write, earlier %0d",
                                                      latency, clear_latency));
          end
        end

        // Exactly one rise for the one done event
        rises = 0;
        rise_edge = -1;
        for (int i = (first_fall > 0) ? first_fall : 1; i < irq_trace_value.size(); i++) begin
          if (irq_trace_value[i] && !irq_trace_value[i-1]) begin
            rises++;
            if (rise_edge < 0) rise_edge = irq_trace_edge[i];
          end
        end
        if (rises == 0) begin
          lost++;
          reg_read(`ILL_REG_IRQ_STATUS, data);
          $display("  trial %0d: the event never reached irq, IRQ_STATUS %h, %0d clears", t, data, clears.size());
        end else if (rises > 1) begin
          extra++;
          $display("  trial %0d: irq rose %0d times for one done event", t, rises);
        end else if (clear_latency >= 0) begin
          foreach (clears[i]) begin
            if ((clears[i] != calibration_write) && (clears[i] + clear_latency == rise_edge)) begin
              collisions++;
              kind_collisions[kind]++;
              $display("  trial %0d: clear taken at edge %0d met the %s event, irq rose at %0d and the cause stayed",
                       t, clears[i], (kind == 0) ? "done" : "idle", rise_edge);
            end
          end
        end
        collect_and_check();
        reg_read(`ILL_REG_IRQ_STATUS, data);
        if ((data & 32'h9) != 32'h9) begin
          // Leave the cause set for the next trial's measurement
          reg_write(`ILL_REG_IRQ_ENABLE, 0);
          job = tiny_job(2, 1);
          ctx = new_job(job);
          submit(ctx, 0);
          do reg_read(`ILL_REG_DONE_COUNT, data); while (data == done_count_seen);
          collect_and_check();
        end
      end
      axil.log_accepts = 1'b0;
      reg_write(`ILL_REG_IRQ_STATUS, 32'hF);
      reg_write(`ILL_REG_IRQ_ENABLE, IRQ_DONE_ABORT);
      $display("[%0d] %s: clear to irq %0d edges (%0d measurements), %0d of %0d done events met a clear, %0d lost, %0d with extra rises",
               sys.cycle, test_name, clear_latency, calibrations, collisions, trials, lost, extra);
      check(calibrations > 0, "case not reached: the clear latency was never measured");
      check(lost == 0, $sformatf("%0d done or idle events lost to a clear", lost));
      check(extra == 0, $sformatf("%0d done or idle events raised irq more than once", extra));
      $display("[%0d] %s: %0d clears met a done cause, %0d an idle cause", sys.cycle, test_name, kind_collisions[0],
               kind_collisions[1]);
      check(kind_collisions[0] > 0, "case not reached: no clear met a done event in its cycle");
      check(kind_collisions[1] > 0, "case not reached: no clear met an idle event in its cycle");
    endtask

    // ------------------------------------------------------------------
    // Queue: completion reports in order, shadowed registers, counters, a full halted queue

    task test_queue_reports();
      logic [31:0] data;
      logic [31:0] status;
      logic [31:0] done_before;
      logic [31:0] completion_before;
      logic [31:0] counters[5];
      logic [31:0] again[5];
      longint submit_accepted;
      longint submit_answered;
      longint submit_rise;
      longint read_accepted;
      longint read_answered;
      longint write_accepted;
      longint write_answered;
      int checking_reads;
      int checking_seen;
      int singles;
      int multiples;
      int tags[$];
      job_t job;
      job_ctx ctx;
      job_ctx batch[$];
      bit halted;

      axil.check_one_at_a_time = 1'b1;

      // STATUS during the entry check, and a staging write held behind SUBMIT
      set_stage("entry check seen from outside", 100000);
      checking_reads = 0;
      checking_seen = 0;
      for (int round = 0; round < 6; round++) begin
        job = tiny_job(3, 2);
        ctx = new_job(job);
        job_regs(job, ctx.regs);
        stage_job(job);
        check(ste_model_entry(ctx.regs, BMODE, active.size()) == 0, "model refuses the staged job");
        ctx.submit_cycle = sys.cycle;
        submit_rise = -1;
        axil.write_offer(`ILL_REG_SUBMIT, 32'h1, 4'hF, 0, 0, submit_accepted);
        fork
          begin
            logic [1:0] resp;
            axil.write_answer(round, resp, submit_answered);
            @(negedge sys.aclk);
            submit_rise = axil.bvalid_rise;
            axil.write_answer(0, resp, write_answered);
          end
          begin
            // Make the staged job illegal while the check runs
            axil.write_offer(`ILL_REG_JOB_MODE, 32'h0, 4'hF, 0, 0, write_accepted);
          end
          begin
            // A write reaches its register two edges after it is taken, as a read beside it shows
            for (int i = 0; i < 3; i++) begin
              scripted_read(`ILL_REG_STATUS, (i == 0) ? round % 3 + 1 : 0, 0, status, read_accepted, read_answered);
              wait (submit_rise >= 0);
              if ((read_accepted >= submit_accepted + 2) && (read_accepted + 1 < submit_rise)) begin
                checking_reads++;
                checking_seen += status[2];
                if (!status[2]) begin
                  $display("  STATUS %h read at edge %0d, SUBMIT taken at %0d, its bvalid from %0d", status,
                           read_accepted, submit_accepted, submit_rise);
                end
              end
            end
          end
        join
        check(write_accepted >= submit_answered, $sformatf("staging write taken at edge %0d before SUBMIT was answered at %0d",
                                                           write_accepted, submit_answered));
        book_submit(ctx, 0);
        wait_jobs(budget(job));
        reg_write(`ILL_REG_JOB_MODE, (BMODE << 8) | 1);
      end
      $display("[%0d] %s: %0d of %0d STATUS reads inside the entry check showed it running", sys.cycle, test_name,
               checking_seen, checking_reads);
      check(checking_reads > 0, "case not reached: no STATUS read inside the entry check");
      check(checking_seen == checking_reads, "STATUS bit 2 clear while the entry check held SUBMIT");

      // Many jobs, every completion seen alone, junk staged behind each submit
      set_stage("completion reports in order", 2000000);
      singles = 0;
      multiples = 0;
      tags = '{16'h0000, 16'hFFFF, 16'h8000, 16'h7FFF};
      for (int i = 0; i < 12; i++) tags.push_back($urandom_range(1, 16'hFFFE));
      reg_write(`ILL_REG_IRQ_ENABLE, 0);
      foreach (tags[i]) begin
        job = tiny_job(6 + i % 4, 2 + i % 3);
        job.tag = tags[i];
        batch.push_back(new_job(job));
      end
      fork
        begin
          foreach (batch[i]) begin
            while (active.size() >= `ILL_QUEUE_DEPTH) wait_cycles(16);
            submit(batch[i], 0);
            foreach (JOB_OFFSETS[r]) reg_write(JOB_OFFSETS[r], $urandom);
          end
        end
        begin
          int taken;
          taken = 0;
          while (taken < batch.size()) begin
            logic [31:0] seen_before;
            // Leave the read channel free between polls, so the submits get their reads in
            wait_cycles(8);
            seen_before = done_count_seen;
            collect_completions(halted);
            if (done_count_seen - seen_before == 1) singles++;
            if (done_count_seen - seen_before > 1) multiples++;
            taken += int'(done_count_seen - seen_before);
            check(!halted, "halt during the completion run");
            if (halted) break;
          end
        end
      join
      check_finished();
      reg_write(`ILL_REG_IRQ_ENABLE, IRQ_DONE_ABORT);
      $display("[%0d] %s: %0d completions seen one at a time, %0d polls saw several", sys.cycle, test_name, singles,
               multiples);
      check((singles == batch.size()) && (multiples == 0), "case not reached: not every completion was seen alone");
      foreach (batch[i]) check(batch[i].done, $sformatf("tag %0d did not complete", batch[i].job.tag));
      batch.delete();

      // Counters hold after a job and are cleared when the next starts
      set_stage("counters held and cleared", 400000);
      job = tiny_job(4, 2);
      job.levels = LEVELS_MAX;
      for (int n = 0; n < LEVELS_MAX; n++) set_level(job, n, 16, 3, LEVELS_MAX - 1 - n, 4, 1);
      run_job(job);
      reg_read(`ILL_REG_JOB_CYCLES, counters[0]);
      reg_read(`ILL_REG_BUSY_CYCLES, counters[1]);
      for (int n = 0; n < 3; n++) reg_read(`ILL_REG_LEVEL0_CYCLES + 12'(4 * n), counters[2+n]);
      for (int n = 0; n < LEVELS_MAX; n++) check(counters[2+n] != 0, $sformatf("LEVEL%0d_CYCLES zero after a %0d-level job",
                                                                                n, LEVELS_MAX));
      wait_cycles(500);
      reg_read(`ILL_REG_JOB_CYCLES, again[0]);
      reg_read(`ILL_REG_BUSY_CYCLES, again[1]);
      for (int n = 0; n < 3; n++) reg_read(`ILL_REG_LEVEL0_CYCLES + 12'(4 * n), again[2+n]);
      check(again == counters, "counters changed after the job completed");
      job = tiny_job(4, 2);
      run_job(job);
      for (int n = 1; n < 3; n++) begin
        reg_expect(`ILL_REG_LEVEL0_CYCLES + 12'(4 * n), 32'hFFFF_FFFF, 0,
                   $sformatf("LEVEL%0d_CYCLES after a one-level job that followed a %0d-level job", n, LEVELS_MAX));
      end

      // A full queue while halted: submit, refuse, flush, resume empty
      set_stage("full queue while halted", 1000000);
      mem.hold_reads = 1'b1;
      mem.arm_errors();
      mem.error_read_burst = 1;
      mem.error_resp = RESP_SLVERR;
      job = tiny_job(6, 3);
      ctx = new_job(job);
      ctx.expect_abort = 1'b1;
      submit_ok(ctx);
      for (int i = 0; i < `ILL_QUEUE_DEPTH - 1; i++) begin
        job = tiny_job(6, 3);
        batch.push_back(new_job(job));
        submit_ok(batch[i]);
      end
      mem.hold_reads = 1'b0;
      wait_jobs(300000);
      mem.disarm_errors();
      check(ctx.aborted, "the first job did not abort");
      reg_read(`ILL_REG_STATUS, status);
      check(status[7:0] == 8'h72, $sformatf("STATUS %h after the abort with 7 jobs behind, expected queue 7 and halted",
                                             status));
      job = tiny_job(6, 3);
      batch.push_back(new_job(job));
      submit(batch[batch.size()-1], 0);
      reg_read(`ILL_REG_STATUS, status);
      check(status[7:0] == 8'h82, $sformatf("STATUS %h with 8 jobs queued while halted", status));
      reg_write(`ILL_REG_IRQ_STATUS, 32'hF);
      job = tiny_job(6, 3);
      ctx = new_job(job);
      submit(ctx, `ILL_ENTRY_QUEUE_FULL);
      job.format = !BMODE;
      ctx = new_job(job);
      submit(ctx, `ILL_ENTRY_QUEUE_FULL);
      reg_expect(`ILL_REG_IRQ_STATUS, 32'hF, 32'h4, "IRQ_STATUS after submits to the full halted queue");
      reg_write(`ILL_REG_IRQ_STATUS, 32'hF);
      reg_read(`ILL_REG_DONE_COUNT, done_before);
      reg_read(`ILL_REG_COMPLETION, completion_before);

      // FLUSH with byte 0 unstrobed, then RESUME with no strobes
      strobed_write(`ILL_REG_CTRL, 32'h2, 4'hE);
      reg_read(`ILL_REG_STATUS, status);
      check(status[7:0] == 8'h02, $sformatf("STATUS %h after FLUSH of the full halted queue", status));
      foreach (batch[i]) begin
        batch[i].killed = 1'b1;
        batch[i].closed_cycle = sys.cycle;
      end
      active.delete();
      batch.delete();
      strobed_write(`ILL_REG_CTRL, 32'h1, 4'h0);
      reg_read(`ILL_REG_STATUS, status);
      check(status[7:0] == 8'h00, $sformatf("STATUS %h after RESUME with an empty queue", status));
      wait_cycles(1000);
      reg_expect(`ILL_REG_DONE_COUNT, 32'hFFFF_FFFF, done_before, "DONE_COUNT after FLUSH and RESUME");
      reg_expect(`ILL_REG_COMPLETION, 32'hFFFF_FFFF, completion_before, "COMPLETION after FLUSH and RESUME");
      reg_expect(`ILL_REG_IRQ_STATUS, 32'hF, 32'h0, "IRQ_STATUS after RESUME with an empty queue");
      reg_expect(`ILL_REG_STATUS, 32'hFF, 32'h00, "STATUS 1000 cycles after RESUME with an empty queue");
      mem.arm_errors();
      job = tiny_job(6, 3);
      run_job(job);
      axil.check_one_at_a_time = 1'b0;
    endtask

    // ------------------------------------------------------------------
    // Abort and RESUME in one cycle: the queue stays halted

    task test_abort_resume_race();
      logic [31:0] status;
      logic [31:0] data;
      int offsets[12] = '{0, 0, -1, 1, 0, -2, 2, 0, -1, 1, 0, 0};
      longint delta;
      int collisions;
      int early;
      int late;
      int unplaced;
      job_t job;
      job_ctx ctx;

      fork
        trace_irq();
      join_none
      axil.gap_max = 0;
      axil.log_accepts = 1'b1;
      mem.fixed_traffic(200, 4);
      delta = -1;
      collisions = 0;
      early = 0;
      late = 0;
      unplaced = 0;

      for (int t = 0; t < 12; t++) begin
        longint submit_edge;
        longint target;
        longint resume_edge;
        longint abort_edge;
        bit seen;
        bit halted;
        set_stage($sformatf("abort and RESUME %0d", t), 100000);
        reg_write(`ILL_REG_IRQ_STATUS, 32'hF);
        reg_write(`ILL_REG_IRQ_ENABLE, 32'h2);
        job = tiny_job(3, 2);
        ctx = new_job(job);
        ctx.expect_abort = 1'b1;
        mem.arm_errors();
        mem.error_read_burst = 1;
        mem.error_resp = RESP_SLVERR;
        axil.accept_log.delete();
        axil.accept_addr_log.delete();
        irq_trace_edge.delete();
        irq_trace_value.delete();
        irq_trace_on = 1'b1;
        submit(ctx, 0);
        submit_edge = -1;
        foreach (axil.accept_log[i]) begin
          if (axil.accept_addr_log[i] == `ILL_REG_SUBMIT) submit_edge = axil.accept_log[i];
        end

        // One RESUME placed by the abort edge of the first trial
        resume_edge = -1;
        if (t > 0) begin
          target = submit_edge + delta - 1 + offsets[t];
          if (axil.clock < target - 1) begin
            logic [1:0] resp;
            longint answered;
            while (axil.clock < target - 1) @(posedge sys.aclk);
            axil.write_offer(`ILL_REG_CTRL, 32'h1, 4'hF, 0, 0, resume_edge);
            axil.write_answer(0, resp, answered);
          end
          if (resume_edge != target) unplaced++;
        end

        // Abort edge from the interrupt, two edges after the cause is set
        wait_irq(20000, seen);
        check(seen, $sformatf("trial %0d: no abort interrupt", t));
        wait_cycles(4);
        irq_trace_on = 1'b0;
        abort_edge = -1;
        foreach (irq_trace_value[i]) begin
          if (irq_trace_value[i]) begin
            abort_edge = irq_trace_edge[i] - 2;
            break;
          end
        end
        reg_read(`ILL_REG_STATUS, status);
        if (t == 0) begin
          delta = abort_edge - submit_edge;
          check(status[1], "STATUS not halted after the abort");
          $display("[%0d] %s: abort %0d edges after SUBMIT was taken", sys.cycle, test_name, delta);
        end else if (resume_edge >= 0) begin
          $display("[%0d] %s: RESUME taken at edge %0d, abort at edge %0d, STATUS %h", sys.cycle, test_name,
                   resume_edge, abort_edge, status);
          if (resume_edge + 1 == abort_edge) begin
            collisions++;
            check(status[1], $sformatf("RESUME taken at edge %0d met the abort at edge %0d and cleared the halt",
                                       resume_edge, abort_edge));
          end else if (resume_edge + 1 < abort_edge) begin
            early++;
            check(status[1], $sformatf("RESUME taken at edge %0d before the abort at edge %0d left the queue running",
                                       resume_edge, abort_edge));
          end else begin
            late++;
            check(!status[1], $sformatf("RESUME taken at edge %0d after the abort at edge %0d left the queue halted",
                                        resume_edge, abort_edge));
          end
        end

        // Take the aborted job and leave the queue running
        do reg_read(`ILL_REG_DONE_COUNT, data); while (data == done_count_seen);
        collect_completions(halted);
        check_finished();
        check(ctx.aborted, $sformatf("trial %0d: the job did not abort", t));
        mem.disarm_errors();
        reg_write(`ILL_REG_CTRL, 32'h1);
      end
      axil.log_accepts = 1'b0;
      reg_write(`ILL_REG_IRQ_STATUS, 32'hF);
      reg_write(`ILL_REG_IRQ_ENABLE, IRQ_DONE_ABORT);
      $display("[%0d] %s: RESUME in the abort's cycle %0d times, before it %0d, after it %0d, %0d not placed", sys.cycle,
               test_name, collisions, early, late, unplaced);
      check(collisions > 0, "case not reached: no RESUME taken in the cycle of an abort");
      job = tiny_job(3, 2);
      mem.arm_errors();
      run_job(job);
    endtask

    task run_regs_test(output bit found);
      found = 1'b1;
      case (test_name)
        "axil_handshakes": test_axil_handshakes();
        "register_map_sweep": test_register_map_sweep();
        "irq_clear_race": test_irq_clear_race();
        "queue_reports": test_queue_reports();
        "abort_resume_race": test_abort_resume_race();
        default: found = 1'b0;
      endcase
    endtask
