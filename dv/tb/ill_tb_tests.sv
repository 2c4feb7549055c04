// Top-level test programs

`include "ill_ste_defs.vh"

// Clock, reset and interrupt as the tests see them
interface ill_tb_sys (
    input logic aclk
);
  logic aresetn;
  logic irq;
  longint cycle = 0;

  always @(posedge aclk) cycle <= cycle + 1;
endinterface

package ill_tb_env_pkg;
  import ill_tb_pkg::*;

`ifdef ILL_TB_BMODE
  localparam bit BMODE = 1'b1;
`else
  localparam bit BMODE = 1'b0;
`endif
  localparam int LEVELS_MAX = BMODE ? 2 : 3;
  localparam int SAMPLE_BYTES = BMODE ? 1 : 2;
  localparam int REPORT_LIMIT = 12;
  localparam int LANES = 16;
  localparam longint unsigned ARENA_BASE = 40'h01_2340_0000;
  localparam longint unsigned ADDRESS_TOP = 64'h100_0000_0000;
  localparam logic [31:0] IRQ_DONE_ABORT = 32'h3;

  // Targets of the requirements
  localparam longint TARGET_JOB_CYCLES = 2400000;
  localparam int TARGET_BUSY_PERCENT = 70;
  localparam real TARGET_RMS = 0.02;
  localparam real TARGET_NCC_ERROR = 1.0 / 1024.0;
  localparam real TARGET_HIT_FRACTION = 0.97;
  localparam real TARGET_STRAIN_POINTS = 0.1;

  // Memory setting of the throughput figures
  localparam int FIGURE_READ_LATENCY = 40;
  localparam int FIGURE_B_DELAY = 20;

  // One submitted job and what the model expects of it
  class job_ctx;
    job_t job;
    int unsigned regs[64];
    int code;
    int count;
    longint unsigned expected[];
    int centre_a[];
    int centre_l[];
    bit searched[];
    byte unsigned byte_writes[];
    int last_record;
    bit expect_abort;
    bit done;
    bit aborted;
    bit killed;
    longint submit_cycle;
    longint closed_cycle;
    int late_beats;
    int order_errors;
    int stray_writes;

    // Case counts over the finest level
    int n_searched;
    int n_zero;
    int n_empty;
    int n_edge;
    int n_masked;
    int n_saturated;
    int n_row_first;
    int n_row_second;
    int n_row_middle;
    int n_row_penultimate;
    int n_row_last;
    int n_first_group;
    int n_tie_corner;

    function new(input job_t job);
      this.job = job;
      job_regs(job, regs);
      code = -1;
      count = 0;
      last_record = -1;
      closed_cycle = 0;
    endfunction
  endclass

  // Test programs over the register driver and the memory
  class ill_tb_env;
    virtual ill_tb_sys sys;
    virtual ill_tb_axil axil;
    ill_tb_mem_ctrl mem;

    string test_name = "smoke";
    int seed = 1;
    int watchdog_scale = 1;
    string stage = "start";
    longint stage_deadline = 0;
    int passed = 0;
    int failed = 0;
    int next_tag = 1;
    longint unsigned arena_next = ARENA_BASE;
    int log_mark = 0;
    bit poll_status_on_submit = 1'b0;
    logic [31:0] done_count_seen = 0;
    logic [31:0] irq_seen = 0;
    logic [31:0] counter_job = 0;
    logic [31:0] counter_busy = 0;
    logic [31:0] counter_level[3] = '{0, 0, 0};
    job_ctx active[$];
    job_ctx finished[$];
    job_ctx all_jobs[$];

    function new(input virtual ill_tb_sys sys, input virtual ill_tb_axil axil, input ill_tb_mem_ctrl mem);
      this.sys = sys;
      this.axil = axil;
      this.mem = mem;
    endfunction

    // Stop a test that stays too long in one stage
    task watchdog();
      forever begin
        @(posedge sys.aclk);
        if ((stage_deadline != 0) && (sys.cycle > stage_deadline)) begin
          failed++;
          $error("%s: watchdog expired at cycle %0d in stage '%s'", test_name, sys.cycle, stage);
          report_and_finish();
        end
      end
    endtask

    // Interrupt low in reset
    task reset_irq_check();
      forever begin
        @(negedge sys.aclk);
        if ((sys.aresetn === 1'b0) && (sys.irq !== 1'b0)) begin
          failed++;
          $error("%s: irq not low in reset at cycle %0d", test_name, sys.cycle);
        end
      end
    endtask

    // ------------------------------------------------------------------
    // Reporting

    function void check(input bit ok, input string message);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        $error("%s: %s", test_name, message);
      end
    endfunction

    // A stage of zero cycles gets the default budget
    function void set_stage(input string name, input longint cycles);
      stage = name;
      stage_deadline = sys.cycle + ((cycles == 0) ? 500000 : cycles);
      $display("[%0d] %s: %s", sys.cycle, test_name, name);
    endfunction

    function void report_and_finish();
      if (axil.protocol_errors != 0) begin
        failed++;
        $error("%s: %0d register bus protocol errors", test_name, axil.protocol_errors);
      end else begin
        passed++;
      end
      if (mem.protocol_errors != 0) begin
        failed++;
        $error("%s: %0d memory bus protocol errors", test_name, mem.protocol_errors);
      end else begin
        passed++;
      end
      $display("%s: %0d read beats, at most %0d reads outstanding, %0d write beats, at most %0d writes outstanding",
               test_name, mem.read_beats, mem.reads_outstanding_max, mem.write_beats,
               mem.writes_outstanding_max);
      $display("%s: %0d read bursts issued while a write burst was open", test_name, mem.reads_during_writes);
      $display("%s: seed %0d, %s", test_name, seed, (failed == 0) ? "PASS" : "FAIL");
      $display("%0d passed, %0d failed", passed, failed);
      // Force a failing exit where the simulator runs on past $error
`ifdef VERILATOR
      if (failed != 0) $fatal(1, "%s failed", test_name);
`endif
      $finish;
    endfunction

    // ------------------------------------------------------------------
    // Register access

    task reg_write(input logic [11:0] addr, input logic [31:0] data);
      bit ok;
      axil.write(addr, data, ok);
      if (!ok) check(1'b0, $sformatf("register write 0x%03h dropped", addr));
    endtask

    task reg_read(input logic [11:0] addr, output logic [31:0] data);
      bit ok;
      axil.read(addr, data, ok);
      if (!ok) check(1'b0, $sformatf("register read 0x%03h dropped", addr));
    endtask

    task reg_expect(input logic [11:0] addr, input logic [31:0] mask, input logic [31:0] value,
                              input string name);
      logic [31:0] data;
      reg_read(addr, data);
      check((data & mask) === (value & mask), $sformatf("%s reads %h, expected %h under mask %h", name, data,
                                                         value, mask));
    endtask

    task wait_cycles(input int count);
      repeat (count) @(posedge sys.aclk);
    endtask

    // Wait for sys.irq high, at most count cycles
    task wait_irq(input int count, output bit seen);
      seen = 1'b0;
      for (int i = 0; i < count; i++) begin
        @(posedge sys.aclk);
        if (sys.irq === 1'b1) begin
          seen = 1'b1;
          return;
        end
      end
    endtask

    function void forget_jobs();
      foreach (active[i]) begin
        active[i].killed = 1'b1;
        active[i].closed_cycle = sys.cycle;
      end
      active.delete();
      finished.delete();
      done_count_seen = 0;
    endfunction

    // Enable the done and abort causes after reset
    task start_engine();
      logic [31:0] id;
      reg_read(`ILL_REG_ID, id);
      check(id == `ILL_ID_VALUE, $sformatf("ID reads %h", id));
      reg_write(`ILL_REG_IRQ_ENABLE, IRQ_DONE_ABORT);
    endtask

    // ------------------------------------------------------------------
    // Memory arena and frames

    function longint unsigned alloc(input longint unsigned bytes, input longint unsigned align,
                                              input longint unsigned offset);
      longint unsigned addr;
      addr = ((arena_next + align - 1) / align) * align + offset;
      arena_next = addr + bytes + 512;
      return addr;
    endfunction

    function void junk(input longint unsigned base, input longint unsigned bytes);
      void'(ste_mem_fill_pattern(PATTERN_RANDOM, int'($urandom), 1, base, int'(bytes), int'(bytes), 1, 0, 0, 0));
    endfunction

    // Place both frames with a padded stride, junk around and between the lines
    function void place_frames(inout job_t job, input int pad, input int margin_lines);
      longint unsigned span;
      int misalign;
      if (job.stride == 0) job.stride = job.samples * SAMPLE_BYTES + pad;
      if (!BMODE) job.stride += job.stride & 1;
      span = longint'(job.stride) * longint'(job.lines + 2 * margin_lines) + 256;
      misalign = BMODE ? $urandom_range(0, 15) : 2 * $urandom_range(0, 7);
      job.frame_a = alloc(span, 4096, 128 + longint'(misalign) + longint'(job.stride) * margin_lines);
      junk(job.frame_a - 128 - longint'(job.stride) * margin_lines, span);
      misalign = BMODE ? $urandom_range(0, 15) : 2 * $urandom_range(0, 7);
      job.frame_b = alloc(span, 4096, 128 + longint'(misalign) + longint'(job.stride) * margin_lines);
      junk(job.frame_b - 128 - longint'(job.stride) * margin_lines, span);
    endfunction

    function void speckle(input job_t job, input int tz_q8, input int tx_q8, input int strain_ppm,
                                    input int snr_db);
      int rc;
      rc = ste_speckle_make(int'($urandom), BMODE, job.frame_a, job.frame_b, job.stride, job.samples, job.lines,
                            tz_q8, tx_q8, strain_ppm, snr_db);
      if (rc != 0) $fatal(1, "%s: speckle generator refused %s", test_name, job_text(job));
    endfunction

    // Frame B as frame A moved by whole samples and lines
    function void shifted_copy(input job_t job, input int tz, input int tx);
      longint unsigned source;
      for (int x = 0; x < job.lines; x++) begin
        source = job.frame_a + longint'(x - tx) * longint'(job.stride) - longint'(tz * SAMPLE_BYTES);
        ste_mem_copy_frame(source, job.frame_b + longint'(x) * longint'(job.stride), job.stride,
                           job.samples * SAMPLE_BYTES, 1);
      end
    endfunction

    // Fill the result area and a guard band on both sides
    function void place_result(inout job_t job);
      longint unsigned count;
      count = longint'(job.nz) * longint'(job.nx);
      job.result = alloc(8 * count + 128, 16, 64 + 8 * longint'($urandom_range(0, 1)));
      for (longint unsigned a = job.result - 64; a < job.result + 8 * count + 64; a += 8) begin
        ste_mem_write64(a, RESULT_FILL);
      end
    endfunction

    // ------------------------------------------------------------------
    // Jobs

    function job_t default_job();
      job_t job;
      job.frame_a = 0;
      job.frame_b = 0;
      job.result = 0;
      job.stride = 0;
      job.samples = 256;
      job.lines = 16;
      job.z0 = 24;
      job.x0 = 1;
      job.dz = 26;
      job.dx = 3;
      job.nz = 8;
      job.nx = 5;
      job.levels = 1;
      job.format = BMODE;
      job.window = 5;
      job.threshold = 9830;
      job.mean_window = 64;
      job.tag = next_tag;
      next_tag = (next_tag + 1) & 16'hFFFF;
      for (int n = 0; n < MAX_LEVELS; n++) begin
        job.ka[n] = 0;
        job.kl[n] = 0;
        job.dlog[n] = 0;
        job.sa[n] = 0;
        job.sl[n] = 0;
      end
      set_level(job, 0, 32, 3, 0, 8, 2);
      return job;
    endfunction

    function void set_level(inout job_t job, input int n, input int ka, input int kl, input int dlog,
                                      input int sa, input int sl);
      job.ka[n] = ka;
      job.kl[n] = kl;
      job.dlog[n] = dlog;
      job.sa[n] = sa;
      job.sl[n] = sl;
    endfunction

    function void set_grid(inout job_t job, input int z0, input int dz, input int nz, input int x0,
                                     input int dx, input int nx);
      job.z0 = z0;
      job.dz = dz;
      job.nz = nz;
      job.x0 = x0;
      job.dx = dx;
      job.nx = nx;
    endfunction

    // Rough sys.cycle count, used only for watchdog budgets
    function longint estimate_cycles(input job_t job);
      longint total;
      longint groups;
      longint beats;
      longint fill;
      longint kernels;
      kernels = longint'(job.nz) * longint'(job.nx);
      total = 4000 + 4 * kernels;
      for (int n = 0; n < job.levels && n < MAX_LEVELS; n++) begin
        groups = longint'(2 * job.sl[n] + 1) * longint'((2 * job.sa[n] + 1 + LANES - 1) / LANES);
        beats = longint'(job.kl[n]) * longint'((job.ka[n] + 15) / 16);
        fill = longint'(job.kl[n] + 2 * job.sl[n]) *
            longint'(((job.ka[n] + 2 * job.sa[n] + 32) * (1 << job.dlog[n]) * SAMPLE_BYTES) / 16 + 4);
        total += kernels * (groups * (beats + 2) + 2 * fill + 40);
      end
      return total;
    endfunction

    function longint budget(input job_t job);
      return watchdog_scale * (4 * estimate_cycles(job) + 100000);
    endfunction

    // Stage the job registers in a random order
    task stage_job(input job_t job);
      int unsigned regs[64];
      int order[$];
      job_regs(job, regs);
      for (int i = 0; i <= 14; i++) order.push_back(i);
      for (int n = 0; n < MAX_LEVELS; n++) begin
        order.push_back(16 + 4 * n);
        order.push_back(17 + 4 * n);
      end
      order.shuffle();
      foreach (order[i]) reg_write(12'h100 + 12'(4 * order[i]), regs[order[i]]);
    endtask

    // Check the model's own results of the last run, and note which cases the job reaches
    function void model_invariants(input job_ctx ctx);
      int info[16];
      int problems;
      int offset_a;
      int offset_l;
      int finest;
      int dlog;
      problems = 0;
      finest = ctx.job.levels - 1;
      dlog = ctx.job.dlog[finest];
      for (int k = 0; k < ctx.count; k++) begin
        for (int level = 0; level < ctx.job.levels; level++) begin
          ste_model_kernel_info(k, level, info);
          offset_a = info[INFO_U] - 256 * (info[INFO_CENTRE_A] + info[INFO_PEAK_A]);
          offset_l = info[INFO_V] - 256 * (info[INFO_CENTRE_L] + info[INFO_PEAK_L]);
          if (info[INFO_EMPTY] != ((info[INFO_A_LO] > info[INFO_A_HI]) || (info[INFO_L_LO] > info[INFO_L_HI]))) begin
            problems++;
            if (problems <= REPORT_LIMIT) $display("  model kernel %0d level %0d: empty flag against window", k, level);
          end
          if (info[INFO_SEARCHED] != 0) begin
            if ((info[INFO_EXACT] == 0) || (info[INFO_NCC] > 32768) || (info[INFO_NCC] < -32768) ||
                (offset_a < -127) || (offset_a > 128) || (offset_l < -127) || (offset_l > 128) ||
                (info[INFO_PEAK_A] < info[INFO_A_LO]) || (info[INFO_PEAK_A] > info[INFO_A_HI]) ||
                (info[INFO_PEAK_L] < info[INFO_L_LO]) || (info[INFO_PEAK_L] > info[INFO_L_HI])) begin
              problems++;
              if (problems <= REPORT_LIMIT) begin
                $display("  model kernel %0d level %0d: exact %0d ncc %0d offsets %0d %0d peak (%0d, %0d) in [%0d, %0d] x [%0d, %0d]",
                         k, level, info[INFO_EXACT], info[INFO_NCC], offset_a, offset_l, info[INFO_PEAK_A],
                         info[INFO_PEAK_L], info[INFO_A_LO], info[INFO_A_HI], info[INFO_L_LO], info[INFO_L_HI]);
              end
            end
          end else if ((info[INFO_U] != 256 * info[INFO_CENTRE_A]) || (info[INFO_V] != 256 * info[INFO_CENTRE_L])) begin
            problems++;
            if (problems <= REPORT_LIMIT) $display("  model kernel %0d level %0d: unsearched kernel off its centre", k, level);
          end

          // Note the cases reached at the finest level
          if (level == finest) begin
            ctx.searched[k] = (info[INFO_SEARCHED] != 0);
            ctx.centre_a[k] = 256 * (info[INFO_CENTRE_A] + info[INFO_PEAK_A]);
            ctx.centre_l[k] = 256 * (info[INFO_CENTRE_L] + info[INFO_PEAK_L]);
            ctx.n_searched += (info[INFO_SEARCHED] != 0);
            ctx.n_zero += (info[INFO_ZERO] != 0);
            ctx.n_empty += (info[INFO_EMPTY] != 0);
            ctx.n_edge += (info[INFO_EDGE] != 0);
            ctx.n_saturated += (info[INFO_NCC] >= 32767);
            if (info[INFO_SEARCHED] != 0) begin
              ctx.n_row_first += (info[INFO_PEAK_L] == info[INFO_L_LO]);
              ctx.n_row_second += (info[INFO_PEAK_L] == info[INFO_L_LO] + 1) && (info[INFO_L_HI] > info[INFO_L_LO] + 1);
              ctx.n_row_middle += (info[INFO_PEAK_L] > info[INFO_L_LO] + 1) && (info[INFO_PEAK_L] < info[INFO_L_HI] - 1);
              ctx.n_row_penultimate += (info[INFO_PEAK_L] == info[INFO_L_HI] - 1) && (info[INFO_L_HI] > info[INFO_L_LO] + 1);
              ctx.n_row_last += (info[INFO_PEAK_L] == info[INFO_L_HI]);
              ctx.n_first_group += (info[INFO_PEAK_A] < info[INFO_A_LO] + LANES);
              ctx.n_tie_corner += (info[INFO_PEAK_A] == info[INFO_A_LO]) && (info[INFO_PEAK_L] == info[INFO_L_LO]);
            end
          end
        end
        ctx.n_masked += int'(ctx.expected[k][0]);
      end
      check(problems == 0, $sformatf("model invariants of tag %0d: %0d problems", ctx.job.tag, problems));
      check(ste_model_errors() == 0, $sformatf("model reports %0d internal errors", ste_model_errors()));
      $display("  model: %0d kernels, %0d searched, %0d zero, %0d empty, %0d edge, %0d masked, %0d saturated",
               ctx.count, ctx.n_searched, ctx.n_zero, ctx.n_empty, ctx.n_edge, ctx.n_masked, ctx.n_saturated);
    endfunction

    // Stage and submit a job; expected_code below zero asks the model
    task submit(input job_ctx ctx, input int expected_code);
      logic [31:0] code;
      logic [31:0] status;
      int model_code;
      int count;

      job_regs(ctx.job, ctx.regs);
      stage_job(ctx.job);
      model_code = ste_model_entry(ctx.regs, BMODE, active.size());
      if (expected_code < 0) begin
        expected_code = model_code;
      end else begin
        check(model_code == expected_code, $sformatf("model gives entry code %0d for %s, the rules give %0d",
                                                     model_code, job_text(ctx.job), expected_code));
      end

      ctx.submit_cycle = sys.cycle;
      fork
        reg_write(`ILL_REG_SUBMIT, 32'h1);
        begin
          logic [31:0] polled;
          if (poll_status_on_submit) begin
            for (int i = 0; i < 4; i++) reg_read(`ILL_REG_STATUS, polled);
          end
        end
      join
      reg_read(`ILL_REG_SUBMIT, code);
      reg_read(`ILL_REG_STATUS, status);
      ctx.code = int'(code[3:0]);
      $display("[%0d] %s: submit %s -> code %0d", sys.cycle, test_name, job_text(ctx.job), ctx.code);
      check(code[3:0] == 4'(expected_code), $sformatf("SUBMIT code %0d, expected %0d", code[3:0], expected_code));
      check(status[11:8] == code[3:0], $sformatf("STATUS entry code %0d against SUBMIT %0d", status[11:8], code[3:0]));
      all_jobs.push_back(ctx);
      if (code[3:0] != 0) return;

      // Two jobs sharing a record area would hide each other's writes
      foreach (all_jobs[i]) begin
        if ((all_jobs[i] != ctx) && (all_jobs[i].count > 0) &&
            (ctx.job.result < all_jobs[i].job.result + 8 * longint'(all_jobs[i].count)) &&
            (all_jobs[i].job.result < ctx.job.result + 8 * longint'(ctx.job.nz * ctx.job.nx))) begin
          $fatal(1, "%s: tag %0d reuses the record area of tag %0d", test_name, ctx.job.tag, all_jobs[i].job.tag);
        end
      end

      // Expected records, taken now while the frames are as the engine reads them
      count = ste_model_run(ctx.regs, BMODE);
      check(count == ctx.job.nz * ctx.job.nx, $sformatf("model ran %0d kernels of %0d", count, ctx.job.nz * ctx.job.nx));
      if (count < 0) count = 0;
      ctx.count = count;
      ctx.expected = new[count];
      ctx.centre_a = new[count];
      ctx.centre_l = new[count];
      ctx.searched = new[count];
      ctx.byte_writes = new[count * RECORD_BYTES];
      for (int k = 0; k < count; k++) ctx.expected[k] = ste_model_record(k);
      model_invariants(ctx);
      active.push_back(ctx);
    endtask

    // Submit a job that must be accepted, first waiting for room in the queue
    task submit_ok(input job_ctx ctx);
      bit seen;
      bit halted;
      while (active.size() >= `ILL_QUEUE_DEPTH) begin
        wait_irq(256, seen);
        collect_completions(halted);
        if (halted) break;
      end
      submit(ctx, 0);
    endtask

    function job_ctx new_job(input job_t job);
      job_ctx ctx;
      ctx = new(job);
      return ctx;
    endfunction

    // Take every completion since the last look
    task collect_completions(output bit halted);
      logic [31:0] done_count;
      logic [31:0] again;
      logic [31:0] completion;
      logic [31:0] err_lo;
      logic [31:0] err_hi;
      int new_jobs;
      job_ctx ctx;

      halted = 1'b0;
      do begin
        reg_read(`ILL_REG_DONE_COUNT, done_count);
        reg_read(`ILL_REG_COMPLETION, completion);
        reg_read(`ILL_REG_DONE_COUNT, again);
      end while (again != done_count);
      new_jobs = int'(done_count - done_count_seen);
      if (new_jobs == 0) return;
      if (new_jobs > active.size()) begin
        check(1'b0, $sformatf("DONE_COUNT moved by %0d with %0d jobs queued", new_jobs, active.size()));
        done_count_seen = done_count;
        return;
      end

      for (int i = 0; i < new_jobs; i++) begin
        ctx = active.pop_front();
        ctx.closed_cycle = sys.cycle;
        if (i == new_jobs - 1) begin
          ctx.aborted = (completion[17:16] == `ILL_OUTCOME_ABORTED);
          check(completion[15:0] == 16'(ctx.job.tag), $sformatf("COMPLETION tag %0d, expected %0d", completion[15:0],
                                                               ctx.job.tag));
          // A job armed with an error aborts exactly when the memory gave one
          check(completion[17:16] == ((ctx.expect_abort && mem.error_seen) ? `ILL_OUTCOME_ABORTED : `ILL_OUTCOME_DONE),
                $sformatf("tag %0d outcome %0d, expected %0d", ctx.job.tag, completion[17:16],
                          (ctx.expect_abort && mem.error_seen) ? 2 : 1));
          if (ctx.aborted) begin
            reg_read(`ILL_REG_ERR_ADDR_LO, err_lo);
            reg_read(`ILL_REG_ERR_ADDR_HI, err_hi);
            $display("[%0d] %s: tag %0d aborted, response %b %s, ERR_ADDR %h", sys.cycle, test_name, ctx.job.tag,
                     completion[19:18], completion[20] ? "write" : "read", {err_hi[7:0], err_lo});
            check(mem.error_seen, "abort with no error response given");
            check(completion[19:18] == mem.error_seen_resp,
                  $sformatf("COMPLETION error response %b, memory gave %b", completion[19:18], mem.error_seen_resp));
            check(completion[20] == mem.error_write,
                  $sformatf("COMPLETION error direction %0d, memory %0d", completion[20], mem.error_write));
            check({err_hi[7:0], err_lo} == 40'(mem.error_addr),
                  $sformatf("ERR_ADDR %h, failing burst at %h", {err_hi[7:0], err_lo}, mem.error_addr));
            check(err_hi[31:8] == 0, "ERR_ADDR_HI upper bits set");
            halted = 1'b1;
          end else begin
            check(completion[20:18] == 0, $sformatf("COMPLETION error fields %b on a done job", completion[20:18]));
          end
        end else begin
          ctx.aborted = 1'b0;
        end
        ctx.done = !ctx.aborted;
        if (ctx.aborted) $display("[%0d] %s: tag %0d aborted", sys.cycle, test_name, ctx.job.tag);
        else $display("[%0d] %s: tag %0d done", sys.cycle, test_name, ctx.job.tag);
        finished.push_back(ctx);
      end
      done_count_seen = done_count;
    endtask

    // Wait until every submitted job has completed, or one has aborted
    task wait_jobs(input longint cycles);
      bit seen;
      bit halted;
      logic [31:0] irq_status;
      set_stage($sformatf("wait for %0d job(s)", active.size()), cycles);
      irq_seen = 0;
      while (active.size() > 0) begin
        wait_irq(512, seen);
        reg_read(`ILL_REG_IRQ_STATUS, irq_status);
        irq_seen |= irq_status;
        if (irq_status[3:0] != 0) reg_write(`ILL_REG_IRQ_STATUS, irq_status);
        collect_completions(halted);
        if (halted) begin
          // Read the causes again, because the abort can land after the first read
          reg_read(`ILL_REG_IRQ_STATUS, irq_status);
          irq_seen |= irq_status;
          if (irq_status[3:0] != 0) reg_write(`ILL_REG_IRQ_STATUS, irq_status);
          break;
        end
      end
      check_finished();
      if (active.size() == 0) report_counters();
      set_stage("jobs complete", 0);
    endtask

    task wait_all(input job_ctx jobs[$]);
      longint total;
      total = 0;
      foreach (jobs[i]) total += budget(jobs[i].job);
      wait_jobs(total);
    endtask

    task report_counters();
      logic [31:0] job_cycles;
      logic [31:0] busy_cycles;
      logic [31:0] level_cycles[3];
      reg_read(`ILL_REG_JOB_CYCLES, job_cycles);
      reg_read(`ILL_REG_BUSY_CYCLES, busy_cycles);
      reg_read(`ILL_REG_LEVEL0_CYCLES, level_cycles[0]);
      reg_read(`ILL_REG_LEVEL1_CYCLES, level_cycles[1]);
      reg_read(`ILL_REG_LEVEL2_CYCLES, level_cycles[2]);
      counter_job = job_cycles;
      counter_busy = busy_cycles;
      counter_level = level_cycles;
      $display("[%0d] %s: JOB_CYCLES %0d, BUSY_CYCLES %0d (%0d%%), LEVEL_CYCLES %0d %0d %0d", sys.cycle, test_name,
               job_cycles, busy_cycles, (job_cycles == 0) ? 0 : (100 * longint'(busy_cycles)) / longint'(job_cycles),
               level_cycles[0], level_cycles[1], level_cycles[2]);
      check(busy_cycles <= job_cycles, "BUSY_CYCLES above JOB_CYCLES");
      for (int n = 0; n < 3; n++) begin
        check(level_cycles[n] <= job_cycles, $sformatf("LEVEL%0d_CYCLES above JOB_CYCLES", n));
      end
    endtask

    // Find the job whose record area holds an address
    function job_ctx owner(input longint unsigned addr);
      for (int i = all_jobs.size() - 1; i >= 0; i--) begin
        if ((all_jobs[i].count > 0) && (addr >= all_jobs[i].job.result) &&
            (addr < all_jobs[i].job.result + 8 * longint'(all_jobs[i].count))) begin
          return all_jobs[i];
        end
      end
      return null;
    endfunction

    // Attribute every new write beat to a record
    function void scan_write_log();
      write_entry_t entry;
      job_ctx ctx;
      longint unsigned addr;
      int record;
      int index;
      int stray;
      bit late_counted;
      stray = 0;
      while (log_mark < mem.write_log.size()) begin
        entry = mem.write_log[log_mark];
        log_mark++;
        late_counted = 1'b0;
        for (int b = 0; b < 16; b++) begin
          if (!entry.strb[b]) continue;
          addr = entry.addr + longint'(b);
          ctx = owner(addr);
          if (ctx == null) begin
            stray++;
            if (stray <= REPORT_LIMIT) begin
              $display("  write of byte %h at cycle %0d lies outside every record area", addr, entry.cycle);
            end
            continue;
          end
          if ((ctx.closed_cycle != 0) && (entry.cycle > ctx.closed_cycle)) begin
            ctx.stray_writes++;
            if (ctx.stray_writes <= REPORT_LIMIT) begin
              $display("  tag %0d: byte %h written at cycle %0d after the job ended at %0d", ctx.job.tag, addr,
                       entry.cycle, ctx.closed_cycle);
            end
          end
          if (!entry.committed) continue;
          record = int'((addr - ctx.job.result) / 8);
          if ((addr - ctx.job.result) % 8 == 0) begin
            if (record <= ctx.last_record) begin
              ctx.order_errors++;
              if (ctx.order_errors <= REPORT_LIMIT) begin
                $display("  tag %0d: record %0d written after record %0d", ctx.job.tag, record, ctx.last_record);
              end
            end
            ctx.last_record = record;
          end
          if (entry.after_error && !late_counted) begin
            ctx.late_beats++;
            late_counted = 1'b1;
          end
          index = int'(addr - ctx.job.result);
          ctx.byte_writes[index] = ctx.byte_writes[index] + 1;
        end
      end
      check(stray == 0, $sformatf("%0d bytes written outside every record area", stray));
    endfunction

    // Compare the records of every completed job
    function void check_finished();
      scan_write_log();
      foreach (finished[i]) check_records(finished[i]);
      finished.delete();
    endfunction

    function void check_records(input job_ctx ctx);
      longint unsigned got;
      int mismatches;
      int written;
      int partial;
      int twice;
      int invariant_errors;
      int offset_a;
      int offset_l;
      int iz;
      int ix;
      bit full_rate;
      mismatches = 0;
      written = 0;
      partial = 0;
      twice = 0;
      invariant_errors = 0;
      full_rate = (ctx.job.dlog[ctx.job.levels-1] == 0);

      for (int k = 0; k < ctx.count; k++) begin
        int bytes_once;
        int bytes_more;
        bytes_once = 0;
        bytes_more = 0;
        for (int b = 0; b < RECORD_BYTES; b++) begin
          bytes_once += (ctx.byte_writes[k*RECORD_BYTES+b] == 1);
          bytes_more += (ctx.byte_writes[k*RECORD_BYTES+b] > 1);
        end
        if (bytes_more != 0) twice++;
        if ((bytes_once != 0) && (bytes_once != RECORD_BYTES)) partial++;
        if (bytes_once == RECORD_BYTES) written++;

        // Compare every record of a done job, and the written ones of an aborted job
        got = ste_mem_read64(ctx.job.result + 8 * longint'(k));
        iz = k % ctx.job.nz;
        ix = k / ctx.job.nz;
        if (ctx.aborted && (bytes_once == 0) && (bytes_more == 0)) begin
          if (got != RESULT_FILL) begin
            mismatches++;
            if (mismatches <= REPORT_LIMIT) begin
              $display("  tag %0d kernel %0d (iz %0d, ix %0d): unwritten record changed to %016h", ctx.job.tag, k, iz,
                       ix, got);
            end
          end
          continue;
        end
        if (got != ctx.expected[k]) begin
          mismatches++;
          if (mismatches <= REPORT_LIMIT) begin
            $display("  tag %0d kernel %0d (iz %0d, ix %0d, z %0d, x %0d):", ctx.job.tag, k, iz, ix,
                     ctx.job.z0 + iz * ctx.job.dz, ctx.job.x0 + ix * ctx.job.dx);
            $display("    expected %s", rec_text(ctx.expected[k]));
            $display("    got      %s", rec_text(got));
          end
        end

        // Record invariants
        offset_a = rec_disp_a(got) - ctx.centre_a[k];
        offset_l = rec_disp_l(got) - ctx.centre_l[k];
        if ((rec_ncc(got) > 32768) || (rec_ncc(got) < -32768) || (got[2] && (rec_ncc(got) != 0)) ||
            (got[0] && (rec_strain(got) != 0)) ||
            (full_rate && ctx.searched[k] && (rec_disp_a(got) > -(1 << 19)) && (rec_disp_a(got) < (1 << 19) - 1) &&
             ((offset_a < -127) || (offset_a > 128))) ||
            (ctx.searched[k] && (rec_disp_l(got) > -(1 << 13)) && (rec_disp_l(got) < (1 << 13) - 1) &&
             ((offset_l < -127) || (offset_l > 128)))) begin
          invariant_errors++;
          if (invariant_errors <= REPORT_LIMIT) begin
            $display("  tag %0d kernel %0d: record breaks an invariant, sub-sample offsets %0d %0d: %s", ctx.job.tag,
                     k, offset_a, offset_l, rec_text(got));
          end
        end
      end

      check(mismatches == 0, $sformatf("tag %0d: %0d of %0d records differ from the model", ctx.job.tag, mismatches,
                                       ctx.count));
      check(invariant_errors == 0, $sformatf("tag %0d: %0d records break an invariant", ctx.job.tag, invariant_errors));
      check(twice == 0, $sformatf("tag %0d: %0d records written more than once", ctx.job.tag, twice));
      check(partial == 0, $sformatf("tag %0d: %0d records written in part", ctx.job.tag, partial));
      check(ctx.order_errors == 0, $sformatf("tag %0d: %0d records out of order", ctx.job.tag, ctx.order_errors));
      check(ctx.stray_writes == 0, $sformatf("tag %0d: %0d bytes written after the job ended", ctx.job.tag,
                                             ctx.stray_writes));
      if (ctx.aborted) begin
        $display("  tag %0d: %0d of %0d records written before the abort, %0d write beats after the error", ctx.job.tag,
                 written, ctx.count, ctx.late_beats);
        check_watch_copy(ctx);
      end else begin
        check(written == ctx.count, $sformatf("tag %0d: %0d of %0d records written", ctx.job.tag, written, ctx.count));
      end
    endfunction

    // Bytes that changed after the error must come from a beat already presented then
    function void check_watch_copy(input job_ctx ctx);
      byte unsigned allowed[longint unsigned];
      longint unsigned word;
      longint unsigned addr;
      int changed;
      int late;
      int base;
      if ((mem.watch_copy.size() == 0) || (mem.watch_lo != ctx.job.result)) return;
      // Beats committed after the copy was taken but presented by the error cycle may change memory
      for (int i = mem.error_log_index; i < mem.write_log.size(); i++) begin
        if (mem.write_log[i].committed && (mem.write_log[i].presented <= mem.error_cycle)) begin
          for (int b = 0; b < 16; b++) begin
            if (mem.write_log[i].strb[b]) allowed[mem.write_log[i].addr+longint'(b)] = 1;
          end
        end
      end
      changed = 0;
      late = allowed.num();
      for (addr = mem.watch_lo; addr < mem.watch_hi; addr += 8) begin
        word = ste_mem_read64(addr);
        base = int'(addr - mem.watch_lo);
        for (int b = 0; b < 8; b++) begin
          if ((word[8*b+:8] != mem.watch_copy[base+b]) &&
              !allowed.exists(addr + longint'(b))) begin
            changed++;
            if (changed <= REPORT_LIMIT) $display("  byte %h changed after the error response", addr + longint'(b));
          end
        end
      end
      $display("  tag %0d: memory compared before and after the error, %0d bytes from beats presented by the error",
               ctx.job.tag, late);
      check(changed == 0, $sformatf("tag %0d: %0d bytes changed after the error response", ctx.job.tag, changed));
    endfunction

    // Submit jobs, wait for them all and check them
    task run_jobs(input job_t jobs[$]);
      job_ctx batch[$];
      foreach (jobs[i]) begin
        batch.push_back(new_job(jobs[i]));
        submit_ok(batch[i]);
      end
      wait_all(batch);
      check(active.size() == 0, "jobs left in the queue");
    endtask

    task run_job(input job_t job);
      job_t jobs[$];
      jobs.push_back(job);
      run_jobs(jobs);
    endtask

    // A small speckle job ready to run
    function job_t speckle_job(input int samples, input int lines, input int tz_q8, input int tx_q8);
      job_t job;
      job = default_job();
      job.samples = samples;
      job.lines = lines;
      place_frames(job, 16 * $urandom_range(0, 2) + 2 * $urandom_range(0, 3), 0);
      speckle(job, tz_q8, tx_q8, -10000, 30);
      return job;
    endfunction

    // Grid spread evenly over the frame with a margin
    function void spread_grid(inout job_t job, input int nz, input int nx, input int margin_z,
                                        input int margin_x);
      int span;
      job.nz = nz;
      job.nx = nx;
      span = job.samples - 1 - 2 * margin_z;
      job.z0 = margin_z;
      job.dz = (nz > 1) ? span / (nz - 1) : 1;
      if (job.dz == 0) begin
        job.dz = 1;
        job.nz = span + 1;
      end
      span = job.lines - 1 - 2 * margin_x;
      job.x0 = margin_x;
      job.dx = (nx > 1) ? span / (nx - 1) : 1;
      if (job.dx == 0) begin
        job.dx = 1;
        job.nx = span + 1;
      end
    endfunction


    // Grid spread over the frame with every level-0 footprint inside it
    function void inner_grid(inout job_t job, input int nz, input int nx);
      int scale;
      scale = 1 << job.dlog[0];
      spread_grid(job, nz, nx, (job.ka[0] / 2 + 1) * scale, job.kl[0] / 2);
    endfunction

    // ------------------------------------------------------------------
    // Random jobs

    function int pick(input int lo, input int hi);
      return (lo >= hi) ? lo : lo + int'($urandom_range(0, hi - lo));
    endfunction

    function job_t random_job(input int levels, input longint cycle_budget);
      job_t job;
      int z_span;
      int x_span;
      job = default_job();
      case ($urandom_range(0, 9))
        0: job.samples = pick(8, 63);
        1, 2, 3, 4, 5, 6: job.samples = pick(64, 511);
        default: job.samples = pick(512, 2048);
      endcase
      job.lines = ($urandom_range(0, 5) == 0) ? pick(1, 3) : pick(4, 40);
      job.levels = levels;
      for (int n = 0; n < levels; n++) begin
        int dlog;
        dlog = (levels == 1) ? (($urandom_range(0, 3) == 0) ? pick(1, 3) : 0) : levels - 1 - n;
        if ((levels > 1) && ($urandom_range(0, 4) == 0)) dlog = pick(0, 3);
        set_level(job, n, ($urandom_range(0, 3) == 0) ? pick(8, 256) : pick(8, 64), pick(1, 15), dlog,
                  ($urandom_range(0, 4) == 0) ? 64 : pick(0, 40), pick(0, 8));
      end
      for (int n = levels; n < MAX_LEVELS; n++) begin
        // Fields of unused levels are left as junk to show they are not checked
        set_level(job, n, pick(0, 511), pick(0, 15), pick(0, 3), pick(0, 127), pick(0, 15));
      end

      // Grid inside the frame
      job.nz = ($urandom_range(0, 4) == 0) ? 1 : pick(2, 40);
      job.nx = ($urandom_range(0, 4) == 0) ? 1 : pick(2, 12);
      if (job.nz > job.samples) job.nz = job.samples;
      if (job.nx > job.lines) job.nx = job.lines;
      job.dz = (job.nz > 1) ? pick(1, (job.samples - 1) / (job.nz - 1)) : pick(0, 50);
      job.dx = (job.nx > 1) ? pick(1, (job.lines - 1) / (job.nx - 1)) : pick(0, 5);
      z_span = (job.nz > 1) ? (job.nz - 1) * job.dz : 0;
      x_span = (job.nx > 1) ? (job.nx - 1) * job.dx : 0;
      job.z0 = pick(0, job.samples - 1 - z_span);
      job.x0 = pick(0, job.lines - 1 - x_span);
      while ((estimate_cycles(job) > cycle_budget) && (job.nz * job.nx > 1)) begin
        if (job.nz >= job.nx) job.nz = (job.nz + 1) / 2;
        else job.nx = (job.nx + 1) / 2;
      end

      job.window = pick(3, 31);
      job.threshold = ($urandom_range(0, 3) == 0) ? int'($urandom_range(0, 65535)) - 32768 : pick(0, 24000);
      job.mean_window = BMODE ? 16 << pick(0, 4) : pick(0, 511);
      place_frames(job, ($urandom_range(0, 1) == 0) ? 0 : pick(1, 100), 0);
      return job;
    endfunction

    function void random_speckle(input job_t job);
      int reach_a;
      int reach_l;
      reach_a = job.sa[0] << job.dlog[0];
      reach_l = job.sl[0];
      if (reach_a > job.samples / 4) reach_a = job.samples / 4;
      speckle(job, pick(-reach_a * 256, reach_a * 256), pick(-reach_l * 256, reach_l * 256), pick(-30000, 30000),
              ($urandom_range(0, 3) == 0) ? 100 : pick(5, 40));
    endfunction

    // ------------------------------------------------------------------
    // Tests

    task test_smoke();
      job_t job;
      job = speckle_job(256, 16, 589, 128);
      place_result(job);
      run_job(job);
    endtask

    task test_register_access();
      logic [31:0] data;
      logic [31:0] value;
      logic [1:0] resp;
      bit ok;
      logic [11:0] job_offsets[$];
      logic [31:0] job_masks[$];
      logic [11:0] unlisted[$];

      set_stage("identity and reset values", 20000);
      reg_expect(`ILL_REG_ID, 32'hFFFF_FFFF, `ILL_ID_VALUE, "ID");
      reg_read(`ILL_REG_BUILD, data);
      check(data[0] == BMODE, $sformatf("BUILD bmode bit %0d", data[0]));
      check(data[3:2] == LEVELS_MAX, $sformatf("BUILD maximum levels %0d", data[3:2]));
      check(data[8:4] == LANES, $sformatf("BUILD lanes %0d", data[8:4]));

      job_offsets = '{12'h100, 12'h104, 12'h108, 12'h10C, 12'h110, 12'h114, 12'h118, 12'h11C, 12'h120, 12'h124,
                      12'h128, 12'h12C, 12'h130, 12'h134, 12'h138, 12'h140, 12'h144, 12'h150, 12'h154, 12'h160,
                      12'h164};
      job_masks = '{32'hFFFF_FFFF, 32'hFF, 32'hFFFF_FFFF, 32'hFF, 32'h00FF_FFFF, 32'h03FF_3FFF, 32'h01FF_3FFF,
                    32'h01FF_3FFF, 32'h01FF_01FF, 32'h103, 32'hFFFF_001F, 32'h1FF, 32'hFFFF_FFFF, 32'hFF, 32'hFFFF,
                    32'h030F_01FF, 32'h000F_007F, 32'h030F_01FF, 32'h000F_007F, 32'h030F_01FF, 32'h000F_007F};
      unlisted = '{12'h044, 12'h048, 12'h0FC, 12'h13C, 12'h148, 12'h14C, 12'h168, 12'h1FC, 12'h200, 12'h800,
                   12'hFFC};

      // Reset values, counters included
      foreach (job_offsets[i]) reg_expect(job_offsets[i], 32'hFFFF_FFFF, 0, $sformatf("reset 0x%03h", job_offsets[i]));
      reg_expect(`ILL_REG_CTRL, 32'hFFFF_FFFF, 0, "reset CTRL");
      reg_expect(`ILL_REG_SUBMIT, 32'hFFFF_FFFF, 0, "reset SUBMIT");
      reg_expect(`ILL_REG_STATUS, 32'hFFFF_FFFF, 0, "reset STATUS");
      reg_expect(`ILL_REG_IRQ_STATUS, 32'hFFFF_FFFF, 0, "reset IRQ_STATUS");
      reg_expect(`ILL_REG_IRQ_ENABLE, 32'hFFFF_FFFF, IRQ_DONE_ABORT, "IRQ_ENABLE after start");
      reg_expect(`ILL_REG_COMPLETION, 32'hFFFF_FFFF, 0, "reset COMPLETION");
      reg_expect(`ILL_REG_DONE_COUNT, 32'hFFFF_FFFF, 0, "reset DONE_COUNT");
      reg_expect(`ILL_REG_ERR_ADDR_LO, 32'hFFFF_FFFF, 0, "reset ERR_ADDR_LO");
      reg_expect(`ILL_REG_ERR_ADDR_HI, 32'hFFFF_FFFF, 0, "reset ERR_ADDR_HI");
      reg_expect(`ILL_REG_JOB_CYCLES, 32'hFFFF_FFFF, 0, "reset JOB_CYCLES");
      reg_expect(`ILL_REG_BUSY_CYCLES, 32'hFFFF_FFFF, 0, "reset BUSY_CYCLES");
      reg_expect(`ILL_REG_LEVEL0_CYCLES, 32'hFFFF_FFFF, 0, "reset LEVEL0_CYCLES");
      reg_expect(`ILL_REG_LEVEL1_CYCLES, 32'hFFFF_FFFF, 0, "reset LEVEL1_CYCLES");
      reg_expect(`ILL_REG_LEVEL2_CYCLES, 32'hFFFF_FFFF, 0, "reset LEVEL2_CYCLES");

      // Job registers read back their fields
      set_stage("job register read-back", 50000);
      for (int pass = 0; pass < 3; pass++) begin
        logic [31:0] values[$];
        foreach (job_offsets[i]) begin
          value = (pass == 0) ? 32'hFFFF_FFFF : $urandom;
          values.push_back(value);
          reg_write(job_offsets[i], value);
        end
        foreach (job_offsets[i]) begin
          reg_read(job_offsets[i], data);
          check((data & job_masks[i]) == (values[i] & job_masks[i]),
                $sformatf("0x%03h reads %h after %h (fields %h)", job_offsets[i], data, values[i], job_masks[i]));
          if ((pass == 0) && ((data & ~job_masks[i]) != 0)) begin
            $display("  note: 0x%03h keeps bits %h outside its fields", job_offsets[i], data & ~job_masks[i]);
          end
        end
      end

      // Write strobes are ignored
      axil.write_strobed(12'h130, 32'h1234_5678, 4'h0, 1'b0, resp, ok);
      reg_expect(12'h130, 32'hFFFF_FFFF, 32'h1234_5678, "RESULT_LO written with strobes 0");
      axil.write_strobed(12'h100, 32'h9ABC_DEF0, 4'h2, 1'b0, resp, ok);
      reg_expect(12'h100, 32'hFFFF_FFFF, 32'h9ABC_DEF0, "FRAME_A_LO written with strobes 0010");

      // Unlisted offsets read zero and ignore writes
      set_stage("unlisted and read-only offsets", 20000);
      foreach (unlisted[i]) begin
        reg_write(unlisted[i], 32'hFFFF_FFFF);
        reg_expect(unlisted[i], 32'hFFFF_FFFF, 0, $sformatf("unlisted 0x%03h", unlisted[i]));
      end
    endtask

    // The read-only and write-only registers, and job registers kept after a submit
    task test_register_roles();
      logic [31:0] data;
      job_t job;
      job_ctx ctx;
      logic [11:0] ro[$];

      set_stage("read-only registers ignore writes", 20000);
      ro = '{`ILL_REG_ID, `ILL_REG_BUILD, `ILL_REG_STATUS, `ILL_REG_COMPLETION, `ILL_REG_DONE_COUNT,
             `ILL_REG_ERR_ADDR_LO, `ILL_REG_ERR_ADDR_HI, `ILL_REG_JOB_CYCLES, `ILL_REG_BUSY_CYCLES,
             `ILL_REG_LEVEL0_CYCLES, `ILL_REG_LEVEL1_CYCLES, `ILL_REG_LEVEL2_CYCLES};
      foreach (ro[i]) begin
        logic [31:0] previous;
        reg_read(ro[i], previous);
        reg_write(ro[i], ~previous);
        reg_expect(ro[i], 32'hFFFF_FFFF, previous, $sformatf("read-only 0x%03h after a write", ro[i]));
      end
      reg_write(`ILL_REG_CTRL, 32'h3);
      reg_expect(`ILL_REG_CTRL, 32'hFFFF_FFFF, 0, "CTRL after writing RESUME and FLUSH while idle");
      reg_expect(`ILL_REG_STATUS, 32'hFFFF_FFFF, 0, "STATUS after RESUME and FLUSH while idle");
      reg_write(`ILL_REG_IRQ_ENABLE, 32'hFFFF_FFFF);
      reg_expect(`ILL_REG_IRQ_ENABLE, 32'hFFFF_FFFF, 32'hF, "IRQ_ENABLE after writing ones");
      reg_write(`ILL_REG_IRQ_ENABLE, IRQ_DONE_ABORT);

      // Job registers keep their values after a submit
      set_stage("job registers kept after a submit", 20000);
      job = speckle_job(128, 8, 300, 0);
      set_grid(job, 20, 20, 4, 2, 2, 3);
      place_result(job);
      ctx = new_job(job);
      submit_ok(ctx);
      for (int i = 0; i < REG_WORDS; i++) begin
        if ((i <= 14) || ((i >= 16) && (i <= 25) && ((i % 4) < 2))) begin
          reg_expect(12'h100 + 12'(4 * i), 32'hFFFF_FFFF, ctx.regs[i], $sformatf("job register 0x%03h after submit",
                                                                                   12'h100 + 4 * i));
        end
      end
      wait_jobs(budget(job));
      reg_expect(`ILL_REG_DONE_COUNT, 32'hFFFF_FFFF, 1, "DONE_COUNT after one job");
      reg_read(`ILL_REG_JOB_CYCLES, data);
      check(data != 0, "JOB_CYCLES zero after a job");
    endtask

    task test_irq();
      logic [31:0] data;
      logic [31:0] again;
      bit seen;
      job_t job;
      job_t bad;
      job_ctx ctx;
      job_ctx first;
      job_ctx second;

      // Reject while masked
      set_stage("reject cause masked", 20000);
      reg_write(`ILL_REG_IRQ_ENABLE, 0);
      job = speckle_job(128, 8, 200, 0);
      set_grid(job, 16, 24, 4, 1, 3, 2);
      place_result(job);
      bad = job;
      bad.levels = 0;
      ctx = new_job(bad);
      submit(ctx, `ILL_ENTRY_LEVEL_COUNT);
      reg_expect(`ILL_REG_IRQ_STATUS, 32'hF, 32'h4, "IRQ_STATUS after a reject");
      wait_irq(20, seen);
      check(!seen, "irq raised by a masked cause");

      // Enable, clear with zero, clear with one
      set_stage("enable and clear", 20000);
      reg_write(`ILL_REG_IRQ_ENABLE, 32'h4);
      wait_irq(3, seen);
      check(seen, "irq not raised within 3 cycles of enabling a pending cause");
      reg_write(`ILL_REG_IRQ_STATUS, 32'h0);
      reg_expect(`ILL_REG_IRQ_STATUS, 32'hF, 32'h4, "IRQ_STATUS after writing 0");
      reg_write(`ILL_REG_IRQ_STATUS, 32'hB);
      reg_expect(`ILL_REG_IRQ_STATUS, 32'hF, 32'h4, "IRQ_STATUS after clearing the other bits");
      reg_write(`ILL_REG_IRQ_STATUS, 32'h4);
      wait_cycles(2);
      check(sys.irq === 1'b0, "irq still high 2 cycles after clearing its cause");
      reg_expect(`ILL_REG_IRQ_STATUS, 32'hF, 32'h0, "IRQ_STATUS after W1C");

      // Done and idle while masked, then enabled one at a time
      set_stage("done and idle", budget(job));
      reg_write(`ILL_REG_IRQ_ENABLE, 0);
      place_result(job);
      ctx = new_job(job);
      submit_ok(ctx);
      do begin
        wait_cycles(64);
        reg_read(`ILL_REG_DONE_COUNT, data);
      end while (data == 0);
      check(sys.irq === 1'b0, "irq high with every cause masked");
      reg_expect(`ILL_REG_IRQ_STATUS, 32'hF, 32'h9, "IRQ_STATUS after the only job");
      reg_write(`ILL_REG_IRQ_ENABLE, 32'h1);
      wait_irq(3, seen);
      check(seen, "irq not raised by the done cause");
      reg_write(`ILL_REG_IRQ_STATUS, 32'h1);
      wait_cycles(2);
      check(sys.irq === 1'b0, "irq high with only idle pending and masked");
      reg_write(`ILL_REG_IRQ_ENABLE, 32'h8);
      wait_irq(3, seen);
      check(seen, "irq not raised by the idle cause");
      reg_write(`ILL_REG_IRQ_STATUS, 32'h8);
      wait_cycles(2);
      check(sys.irq === 1'b0, "irq high after clearing idle");
      collect_and_check();

      // Idle is not set while a job waits behind the done one
      set_stage("idle only with an empty queue", 2 * budget(job) + 50000);
      reg_write(`ILL_REG_IRQ_ENABLE, 0);
      job.tag = next_tag++;
      place_result(job);
      first = new_job(job);
      job.tag = next_tag++;
      place_result(job);
      second = new_job(job);
      submit_ok(first);
      submit_ok(second);
      do begin
        reg_read(`ILL_REG_IRQ_STATUS, data);
        reg_read(`ILL_REG_DONE_COUNT, again);
      end while (data[0] == 0);
      if (again == done_count_seen + 1) begin
        check(data[3] == 0, "idle cause set with a job still queued");
      end
      do begin
        wait_cycles(64);
        reg_read(`ILL_REG_DONE_COUNT, again);
      end while (again != done_count_seen + 2);
      reg_expect(`ILL_REG_IRQ_STATUS, 32'h9, 32'h9, "done and idle causes after the queue drained");
      reg_write(`ILL_REG_IRQ_STATUS, 32'hF);
      reg_write(`ILL_REG_IRQ_ENABLE, IRQ_DONE_ABORT);
      collect_and_check();
    endtask

    task collect_and_check();
      bit halted;
      collect_completions(halted);
      check_finished();
    endtask

    // One illegal job per entry rule, compared with the model
    task test_entry_rules();
      job_t base;
      job_t job;
      job_ctx ctx;
      logic [31:0] data;
      int rejected;

      base = speckle_job(96, 6, 256, 0);
      set_grid(base, 10, 20, 4, 1, 2, 3);
      place_result(base);
      rejected = 0;

      set_stage("entry rules", 400000);
      reg_write(`ILL_REG_IRQ_ENABLE, 0);

      // Each case: mutate, then submit with the rule's code
      for (int c = 0; c < 40; c++) begin
        int code;
        string name;
        job = base;
        job.tag = next_tag++;
        code = -1;
        case (c)
          0: begin job.format = !BMODE; code = `ILL_ENTRY_FORMAT; name = "format"; end
          1: begin job.lines = 0; code = `ILL_ENTRY_FRAME_SIZE; name = "L 0"; end
          2: begin job.lines = 513; code = `ILL_ENTRY_FRAME_SIZE; name = "L 513"; end
          3: begin job.samples = 7; code = `ILL_ENTRY_FRAME_SIZE; name = "N 7"; end
          4: begin job.samples = 8193; code = `ILL_ENTRY_FRAME_SIZE; name = "N 8193"; end
          5: begin job.frame_a += 1; code = BMODE ? 0 : `ILL_ENTRY_ALIGN; name = "frame A odd"; end
          6: begin job.frame_b += 1; code = BMODE ? 0 : `ILL_ENTRY_ALIGN; name = "frame B odd"; end
          7: begin job.stride += 1; code = BMODE ? 0 : `ILL_ENTRY_ALIGN; name = "stride odd"; end
          8: begin job.result += 4; code = `ILL_ENTRY_ALIGN; name = "result not a multiple of 8"; end
          9: begin job.stride = job.samples * SAMPLE_BYTES - SAMPLE_BYTES; code = `ILL_ENTRY_STRIDE; name = "stride short"; end
          10: begin
            job.frame_a = ADDRESS_TOP - longint'((job.lines - 1) * job.stride + job.samples * SAMPLE_BYTES) + 2;
            code = `ILL_ENTRY_ADDRESS; name = "frame A beyond 2^40";
          end
          11: begin
            job.frame_b = ADDRESS_TOP - longint'((job.lines - 1) * job.stride + job.samples * SAMPLE_BYTES) + 2;
            code = `ILL_ENTRY_ADDRESS; name = "frame B beyond 2^40";
          end
          12: begin
            job.result = ADDRESS_TOP - 8 * longint'(job.nz * job.nx) + 8;
            code = `ILL_ENTRY_ADDRESS; name = "records beyond 2^40";
          end
          13: begin job.nz = 0; code = `ILL_ENTRY_GRID_COUNT; name = "nz 0"; end
          14: begin job.nx = 0; code = `ILL_ENTRY_GRID_COUNT; name = "nx 0"; end
          15: begin job.nz = 257; job.dz = 0; code = `ILL_ENTRY_GRID_COUNT; name = "nz 257"; end
          16: begin job.nx = 257; job.dx = 0; code = `ILL_ENTRY_GRID_COUNT; name = "nx 257"; end
          17: begin job.nz = 128; job.nx = 65; code = `ILL_ENTRY_GRID_COUNT; name = "nz nx 8320"; end
          18: begin job.z0 = job.samples - 3 * job.dz; code = `ILL_ENTRY_GRID_RANGE; name = "last z N"; end
          19: begin job.x0 = job.lines - 2 * job.dx; code = `ILL_ENTRY_GRID_RANGE; name = "last x L"; end
          20: begin job.dz = 0; code = `ILL_ENTRY_GRID_RANGE; name = "dz 0 with nz 4"; end
          21: begin job.dx = 0; code = `ILL_ENTRY_GRID_RANGE; name = "dx 0 with nx 3"; end
          22: begin job.levels = 0; code = `ILL_ENTRY_LEVEL_COUNT; name = "levels 0"; end
          23: begin
            job.levels = 3;
            set_level(job, 1, 32, 3, 0, 4, 1);
            set_level(job, 2, 32, 3, 0, 4, 1);
            code = BMODE ? `ILL_ENTRY_LEVEL_COUNT : -3; name = "levels 3";
          end
          24: begin job.ka[0] = 7; code = `ILL_ENTRY_KERNEL; name = "Ka 7"; end
          25: begin job.ka[0] = 257; code = `ILL_ENTRY_KERNEL; name = "Ka 257"; end
          26: begin job.kl[0] = 0; code = `ILL_ENTRY_KERNEL; name = "Kl 0"; end
          27: begin
            job.levels = 2;
            set_level(job, 1, 300, 3, 0, 4, 1);
            code = `ILL_ENTRY_KERNEL; name = "Ka 300 on level 1";
          end
          28: begin job.sa[0] = 65; code = `ILL_ENTRY_SEARCH; name = "Sa 65"; end
          29: begin job.sl[0] = 9; code = `ILL_ENTRY_SEARCH; name = "Sl 9"; end
          30: begin
            job.levels = 2;
            set_level(job, 1, 16, 3, 0, 100, 1);
            code = `ILL_ENTRY_SEARCH; name = "Sa 100 on level 1";
          end
          31: begin job.window = 2; code = `ILL_ENTRY_STRAIN; name = "W 2"; end
          32: begin job.window = 0; code = `ILL_ENTRY_STRAIN; name = "W 0"; end
          33: begin job.lines = 0; job.nz = 0; job.window = 1; code = `ILL_ENTRY_FRAME_SIZE; name = "rules 3, 7 and 12"; end
          34: begin job.nx = 0; job.sa[0] = 65; code = `ILL_ENTRY_GRID_COUNT; name = "rules 7 and 11"; end
          35: begin job.format = !BMODE; job.samples = 4; code = `ILL_ENTRY_FORMAT; name = "rules 2 and 3"; end
          36: begin
            set_level(job, 1, 511, 0, 3, 127, 15);
            set_level(job, 2, 0, 15, 3, 127, 15);
            code = -2; name = "junk in unused levels";
          end
          37: begin job.window = 31; job.threshold = -32768; job.mean_window = BMODE ? 256 : 511; job.tag = 16'hFFFF; code = -2;
            name = "W 31, extreme threshold, mean window and tag"; end
          38: begin job.result = ADDRESS_TOP - 8 * longint'(job.nz * job.nx); code = -2; name = "records end at 2^40"; end
          39: begin job.frame_b = ADDRESS_TOP - longint'((job.lines - 1) * job.stride + job.samples * SAMPLE_BYTES);
            code = -2; name = "frame B ends at 2^40"; end
          default: ;
        endcase
        if (code == 0) code = -2;
        if (code == -3) continue;

        // Accepted cases run to completion; a frame at the top of memory gets speckle there
        if (code == -2) begin
          $display("[%0d] %s: legal case '%s'", sys.cycle, test_name, name);
          if (job.result == base.result) place_result(job);
          if (c == 38) begin
            for (longint unsigned a = job.result - 64; a < ADDRESS_TOP; a += 8) ste_mem_write64(a, RESULT_FILL);
          end
          if (c == 39) begin
            void'(ste_mem_fill_pattern(PATTERN_RANDOM, int'($urandom), BMODE, job.frame_b, job.stride, job.samples,
                                       job.lines, 0, 0, 0));
          end
          ctx = new_job(job);
          submit(ctx, 0);
          wait_jobs(budget(job));
          continue;
        end

        $display("[%0d] %s: illegal case '%s'", sys.cycle, test_name, name);
        ctx = new_job(job);
        submit(ctx, code);
        reg_read(`ILL_REG_IRQ_STATUS, data);
        check(data[2] == 1'b1, $sformatf("reject cause not set by '%s'", name));
        reg_write(`ILL_REG_IRQ_STATUS, 32'h4);
        reg_read(`ILL_REG_STATUS, data);
        check(data[7:4] == 0, $sformatf("'%s' queued %0d jobs", name, data[7:4]));
        reg_expect(`ILL_REG_DONE_COUNT, 32'hFFFF_FFFF, done_count_seen, $sformatf("DONE_COUNT after '%s'", name));
        rejected++;
      end
      reg_write(`ILL_REG_IRQ_ENABLE, IRQ_DONE_ABORT);
      $display("[%0d] %s: %0d illegal jobs rejected", sys.cycle, test_name, rejected);

      // STATUS is served while the entry check holds the write response
      set_stage("STATUS during the entry check", 100000);
      job = base;
      job.tag = next_tag++;
      place_result(job);
      ctx = new_job(job);
      poll_status_on_submit = 1'b1;
      submit_ok(ctx);
      poll_status_on_submit = 1'b0;
      wait_jobs(budget(job));
    endtask

    task test_queue_full();
      job_t job;
      job_t bad;
      job_ctx batch[$];
      job_ctx ctx;
      logic [31:0] data;

      set_stage("fill the queue with reads held", 200000);
      mem.hold_reads = 1'b1;
      job = speckle_job(128, 8, 300, 100);
      set_grid(job, 16, 30, 4, 1, 3, 3);
      for (int i = 0; i < `ILL_QUEUE_DEPTH; i++) begin
        job.tag = next_tag++;
        place_result(job);
        batch.push_back(new_job(job));
        submit_ok(batch[i]);
        reg_read(`ILL_REG_STATUS, data);
        check(data[7:4] == i + 1, $sformatf("STATUS queue %0d after %0d submits", data[7:4], i + 1));
      end
      reg_read(`ILL_REG_STATUS, data);
      check(data[0] == 1'b1, "STATUS not busy with reads held");

      // A legal job and an illegal one are both refused for the full queue
      reg_write(`ILL_REG_IRQ_STATUS, 32'hF);
      job.tag = next_tag++;
      place_result(job);
      ctx = new_job(job);
      submit(ctx, `ILL_ENTRY_QUEUE_FULL);
      bad = job;
      bad.format = !BMODE;
      ctx = new_job(bad);
      submit(ctx, `ILL_ENTRY_QUEUE_FULL);
      reg_expect(`ILL_REG_IRQ_STATUS, 32'h4, 32'h4, "reject cause after a full queue");
      reg_read(`ILL_REG_STATUS, data);
      check(data[7:4] == 8, $sformatf("STATUS queue %0d after the refused submits", data[7:4]));

      // Release and drain
      mem.hold_reads = 1'b0;
      wait_all(batch);
      reg_expect(`ILL_REG_STATUS, 32'hFF, 0, "STATUS after the queue drained");
      job.tag = next_tag++;
      place_result(job);
      run_job(job);
    endtask

    // Abort with jobs queued, then halt, resume and flush
    task test_halt_flush();
      job_t job;
      job_ctx a;
      job_ctx b;
      job_ctx c;
      job_ctx d;
      job_ctx batch[$];
      logic [31:0] data;
      logic [31:0] done_before;
      longint read_bursts;

      job = speckle_job(128, 8, 300, 100);
      set_grid(job, 16, 30, 4, 1, 3, 3);

      // First abort: a read error with two jobs behind
      set_stage("abort with jobs queued", 300000);
      mem.hold_reads = 1'b1;
      mem.arm_errors();
      mem.error_read_burst = 1;
      mem.error_resp = RESP_SLVERR;
      place_result(job);
      a = new_job(job);
      a.expect_abort = 1'b1;
      submit_ok(a);
      for (int i = 0; i < 2; i++) begin
        job.tag = next_tag++;
        place_result(job);
        batch.push_back(new_job(job));
        submit_ok(batch[i]);
      end
      mem.hold_reads = 1'b0;
      wait_jobs(300000);
      mem.disarm_errors();
      check(a.aborted, "first job did not abort");
      reg_read(`ILL_REG_STATUS, data);
      check(data[1] == 1'b1, "STATUS not halted after the abort");
      check(data[0] == 1'b0, "STATUS busy while halted");
      check(data[7:4] == 2, $sformatf("STATUS queue %0d while halted, expected 2", data[7:4]));
      check(irq_seen[1], "abort cause not seen");

      // Nothing starts while halted, and a submit is still queued
      read_bursts = mem.read_bursts;
      wait_cycles(2000);
      check(mem.read_bursts == read_bursts, "reads issued while halted");
      job.tag = next_tag++;
      place_result(job);
      batch.push_back(new_job(job));
      submit_ok(batch[2]);
      reg_read(`ILL_REG_STATUS, data);
      check(data[7:4] == 3, $sformatf("STATUS queue %0d after a submit while halted", data[7:4]));
      mem.arm_errors();
      reg_write(`ILL_REG_CTRL, 32'h1);
      reg_read(`ILL_REG_STATUS, data);
      check(data[1] == 1'b0, "RESUME left the halt set");
      wait_all(batch);
      batch.delete();

      // Second abort: a write error, then FLUSH discards the queue
      set_stage("flush after an abort", 300000);
      mem.hold_reads = 1'b1;
      mem.arm_errors();
      mem.error_write_burst = 1;
      mem.error_resp = RESP_DECERR;
      job.tag = next_tag++;
      place_result(job);
      a = new_job(job);
      a.expect_abort = 1'b1;
      submit_ok(a);
      for (int i = 0; i < 3; i++) begin
        job.tag = next_tag++;
        place_result(job);
        batch.push_back(new_job(job));
        submit_ok(batch[i]);
      end
      mem.hold_reads = 1'b0;
      wait_jobs(300000);
      mem.disarm_errors();
      check(a.aborted, "write error did not abort");
      check(irq_seen[1], "abort cause not seen after the write error");
      mem.arm_errors();
      reg_read(`ILL_REG_DONE_COUNT, done_before);
      reg_write(`ILL_REG_CTRL, 32'h2);
      reg_read(`ILL_REG_STATUS, data);
      check(data[7:4] == 0, $sformatf("STATUS queue %0d after FLUSH", data[7:4]));
      check(data[1] == 1'b1, "FLUSH cleared the halt");
      foreach (batch[i]) begin
        batch[i].killed = 1'b1;
        batch[i].closed_cycle = sys.cycle;
      end
      active.delete();
      batch.delete();
      reg_write(`ILL_REG_CTRL, 32'h1);
      wait_cycles(2000);
      reg_expect(`ILL_REG_DONE_COUNT, 32'hFFFF_FFFF, done_before, "DONE_COUNT after discarded jobs");
      reg_expect(`ILL_REG_STATUS, 32'hFF, 0, "STATUS after FLUSH and RESUME");
      job.tag = next_tag++;
      place_result(job);
      run_job(job);

      // Third abort: RESUME and FLUSH together flush first
      set_stage("RESUME and FLUSH together", 300000);
      mem.hold_reads = 1'b1;
      mem.arm_errors();
      mem.error_read_burst = 2;
      mem.error_resp = RESP_SLVERR;
      job.tag = next_tag++;
      place_result(job);
      a = new_job(job);
      a.expect_abort = 1'b1;
      submit_ok(a);
      job.tag = next_tag++;
      place_result(job);
      b = new_job(job);
      submit_ok(b);
      mem.hold_reads = 1'b0;
      wait_jobs(300000);
      mem.disarm_errors();
      mem.arm_errors();
      reg_read(`ILL_REG_DONE_COUNT, done_before);
      reg_write(`ILL_REG_CTRL, 32'h3);
      b.killed = 1'b1;
      b.closed_cycle = sys.cycle;
      active.delete();
      wait_cycles(2000);
      reg_expect(`ILL_REG_STATUS, 32'hFF, 0, "STATUS after RESUME and FLUSH together");
      reg_expect(`ILL_REG_DONE_COUNT, 32'hFFFF_FFFF, done_before, "DONE_COUNT after RESUME and FLUSH together");

      // FLUSH while running drops only the waiting jobs
      set_stage("FLUSH while running", 300000);
      mem.arm_errors();
      mem.hold_reads = 1'b1;
      job.tag = next_tag++;
      place_result(job);
      c = new_job(job);
      submit_ok(c);
      job.tag = next_tag++;
      place_result(job);
      d = new_job(job);
      submit_ok(d);
      reg_write(`ILL_REG_CTRL, 32'h2);
      reg_read(`ILL_REG_STATUS, data);
      check(data[7:4] == 1, $sformatf("STATUS queue %0d after FLUSH with one job running", data[7:4]));
      void'(active.pop_back());
      d.killed = 1'b1;
      d.closed_cycle = sys.cycle;
      mem.hold_reads = 1'b0;
      wait_jobs(300000);
      check(c.done, "running job lost by FLUSH");
    endtask

    // Directed shapes
    task test_kernel_one_line();
      job_t jobs[$];
      job_t job;
      int ka[3] = '{8, 64, 256};
      for (int i = 0; i < 3; i++) begin
        job = speckle_job(512, 12, 700, 256);
        set_level(job, 0, ka[i], 1, 0, 16, 3);
        inner_grid(job, 12, 6);
        place_result(job);
        jobs.push_back(job);
      end
      run_jobs(jobs);
    endtask

    task test_kernel_limits();
      job_t jobs[$];
      job_t job;
      int ka[4] = '{8, 8, 256, 256};
      int kl[4] = '{1, 15, 1, 15};
      for (int i = 0; i < 4; i++) begin
        job = speckle_job(640, 20, -900, -200);
        set_level(job, 0, ka[i], kl[i], 0, 12, 2);
        inner_grid(job, 6, 4);
        place_result(job);
        jobs.push_back(job);
      end
      run_jobs(jobs);
    endtask

    task test_search_limits();
      job_t jobs[$];
      job_t job;
      int sa[4] = '{0, 64, 0, 64};
      int sl[4] = '{0, 0, 8, 8};
      for (int i = 0; i < 4; i++) begin
        job = speckle_job(400, 24, 5000, 700);
        set_level(job, 0, 24, 3, 0, sa[i], sl[i]);
        inner_grid(job, 6, 5);
        place_result(job);
        jobs.push_back(job);
      end
      run_jobs(jobs);
    endtask

    task test_decimation();
      job_t jobs[$];
      job_t job;
      for (int d = 0; d < 4; d++) begin
        job = speckle_job(1024, 10, 2000 << d, 0);
        set_level(job, 0, 24, 3, d, 10, 1);
        inner_grid(job, 8, 4);
        place_result(job);
        jobs.push_back(job);
      end
      run_jobs(jobs);
    endtask

    // Kernels clipped at every frame edge, one kernel larger than the frame
    task test_edge_clip();
      job_t jobs[$];
      job_t job;
      job = speckle_job(200, 12, 400, 200);
      set_level(job, 0, 64, 7, 0, 16, 3);
      set_grid(job, 0, 199 / 7, 8, 0, 11 / 3, 4);
      job.z0 = 199 - 7 * job.dz;
      place_result(job);
      jobs.push_back(job);
      job = speckle_job(100, 5, -300, -150);
      set_level(job, 0, 256, 15, 0, 20, 4);
      set_grid(job, 0, 33, 4, 0, 2, 3);
      job.z0 = 0;
      place_result(job);
      jobs.push_back(job);
      job = speckle_job(64, 3, 0, 0);
      set_level(job, 0, 200, 9, 1, 64, 8);
      set_grid(job, 0, 63, 2, 0, 2, 2);
      place_result(job);
      jobs.push_back(job);
      run_jobs(jobs);
    endtask

    // A zero strip and zero lines in frame A, a zero band in frame B
    task test_zero_energy();
      job_t job;
      job_t jobs[$];
      job_ctx first;

      job = speckle_job(320, 12, 500, 0);
      void'(ste_mem_fill_pattern(PATTERN_ZERO_SAMPLES, 0, BMODE, job.frame_a, job.stride, job.samples, job.lines, 0,
                                 96, 80));
      void'(ste_mem_fill_pattern(PATTERN_ZERO_LINES, 0, BMODE, job.frame_a, job.stride, job.samples, job.lines, 0, 5,
                                 2));
      set_level(job, 0, 16, 1, 0, 12, 2);
      set_grid(job, 8, 16, 19, 0, 1, 12);
      place_result(job);
      jobs.push_back(job);

      job = speckle_job(320, 12, 500, 0);
      void'(ste_mem_fill_pattern(PATTERN_ZERO_SAMPLES, 0, BMODE, job.frame_b, job.stride, job.samples, job.lines, 0,
                                 0, 60));
      set_level(job, 0, 16, 3, 0, 32, 2);
      set_grid(job, 4, 8, 12, 0, 2, 6);
      place_result(job);
      jobs.push_back(job);

      job = speckle_job(256, 8, 0, 0);
      void'(ste_mem_fill_pattern(PATTERN_ZERO_LINES, 0, BMODE, job.frame_b, job.stride, job.samples, job.lines, 0, 0,
                                 4));
      set_level(job, 0, 24, 1, 0, 8, 4);
      set_grid(job, 20, 20, 10, 0, 1, 8);
      place_result(job);
      jobs.push_back(job);

      first = new_job(jobs[0]);
      submit_ok(first);
      run_jobs(jobs[1:2]);
      check(first.n_zero > 0, "no zero-energy kernel reached");
    endtask

    task test_identical_frames();
      job_t job;
      job_ctx ctx;
      job = speckle_job(384, 10, 0, 0);
      ste_mem_copy_frame(job.frame_a, job.frame_b, job.stride, job.samples * SAMPLE_BYTES, job.lines);
      set_level(job, 0, 48, 5, 0, 16, 3);
      inner_grid(job, 10, 5);
      place_result(job);
      ctx = new_job(job);
      submit_ok(ctx);
      wait_jobs(budget(job));
      check(ctx.n_saturated > 0, "identical frames gave no saturated NCC");
    endtask

    // Constant and periodic frames give exact ties
    task test_exact_ties();
      job_t job;
      job_ctx constant;
      job_ctx periodic;
      longint unsigned word;

      job = default_job();
      job.samples = 256;
      job.lines = 8;
      place_frames(job, 0, 0);
      void'(ste_mem_fill_pattern(PATTERN_CONSTANT, 0, BMODE, job.frame_a, job.stride, job.samples, job.lines,
                                 BMODE ? 100 : 1000, 0, 0));
      void'(ste_mem_fill_pattern(PATTERN_CONSTANT, 0, BMODE, job.frame_b, job.stride, job.samples, job.lines,
                                 BMODE ? 90 : -700, 0, 0));
      set_level(job, 0, 16, 3, 0, 20, 2);
      spread_grid(job, 8, 4, 0, 0);
      place_result(job);
      constant = new_job(job);
      submit_ok(constant);

      // Period of 8 samples, every line alike
      job = default_job();
      job.samples = 256;
      job.lines = 8;
      place_frames(job, 0, 0);
      for (int x = 0; x < job.lines; x++) begin
        for (int z = 0; z < job.samples; z++) begin
          int value;
          value = (z % 8) * (BMODE ? 20 : 3000) - (BMODE ? 0 : 9000);
          for (int b = 0; b < SAMPLE_BYTES; b++) begin
            word = ste_mem_read64(job.frame_a + longint'(x * job.stride + z * SAMPLE_BYTES + b));
            word[7:0] = 8'(value >> (8 * b));
            ste_mem_write64(job.frame_a + longint'(x * job.stride + z * SAMPLE_BYTES + b), word);
          end
        end
      end
      shifted_copy(job, 3, 0);
      set_level(job, 0, 16, 2, 0, 24, 3);
      spread_grid(job, 8, 4, 0, 0);
      place_result(job);
      periodic = new_job(job);
      submit_ok(periodic);
      wait_jobs(budget(job) * 2);
      check(constant.n_tie_corner == constant.n_searched, "constant frames: a peak away from the first lag");
    endtask

    task test_largest_frame();
      job_t job;
      set_stage("make the largest frames", 1000);
      job = default_job();
      job.samples = `ILL_MAX_SAMPLES;
      job.lines = `ILL_MAX_LINES;
      place_frames(job, 32, 0);
      speckle(job, 1500, 300, -5000, 30);
      set_level(job, 0, 8, 1, 0, 16, 2);
      set_grid(job, 4, 545, 16, 0, 73, 8);
      place_result(job);
      run_job(job);
    endtask

    task test_back_to_back();
      job_t jobs[$];
      job_t job;
      job = speckle_job(512, 20, 1200, 300);
      set_level(job, 0, 40, 5, 0, 16, 2);
      inner_grid(job, 10, 6);
      place_result(job);
      jobs.push_back(job);
      job = speckle_job(64, 4, -200, 0);
      set_level(job, 0, 8, 1, 0, 4, 0);
      set_grid(job, 30, 1, 1, 2, 1, 1);
      place_result(job);
      jobs.push_back(job);
      job = speckle_job(1000, 9, 3000, -400);
      set_level(job, 0, 128, 9, 1, 24, 3);
      inner_grid(job, 5, 3);
      place_result(job);
      jobs.push_back(job);
      job = speckle_job(256, 16, 500, 100);
      set_level(job, 0, 16, 3, 0, 8, 2);
      inner_grid(job, 16, 16);
      place_result(job);
      jobs.push_back(job);
      run_jobs(jobs);
    endtask

    // Single-lag axes run right behind a job with full ranges
    task test_single_lag();
      job_t jobs[$];
      job_t job;
      job = speckle_job(512, 20, 900, 400);
      set_level(job, 0, 16, 3, 0, 64, 8);
      inner_grid(job, 8, 5);
      place_result(job);
      jobs.push_back(job);
      for (int i = 0; i < 3; i++) begin
        job = speckle_job(512, 20, 900, 400);
        set_level(job, 0, 16, 3, 0, (i == 1) ? 0 : ((i == 0) ? 0 : 64), (i == 2) ? 0 : ((i == 0) ? 0 : 8));
        inner_grid(job, 8, 5);
        place_result(job);
        jobs.push_back(job);
      end

      // The footprint covers the frame, so each axis has one legal lag
      job = speckle_job(64, 5, 0, 0);
      set_level(job, 0, 64, 5, 0, 12, 3);
      set_grid(job, 32, 1, 1, 2, 1, 1);
      place_result(job);
      jobs.push_back(job);
      job = speckle_job(64, 9, 0, 0);
      set_level(job, 0, 64, 3, 0, 8, 8);
      set_grid(job, 32, 1, 1, 1, 3, 3);
      place_result(job);
      jobs.push_back(job);
      run_jobs(jobs);
    endtask

    // One-beat groups with the write channel stalled
    task test_stall_small_groups();
      job_t job;
      job = speckle_job(512, 16, 2000, 300);
      set_level(job, 0, 8, 1, 0, 64, 8);
      inner_grid(job, 48, 4);
      place_result(job);
      mem.w_ready_percent = 5;
      mem.aw_ready_percent = 20;
      mem.b_delay_min = 20;
      mem.b_delay_max = 200;
      mem.write_stall_at_burst = 1;
      mem.write_stall_cycles = 4000;
      run_job(job);
    endtask

    task test_write_stall_long();
      job_t job;
      job = speckle_job(768, 12, 1000, 200);
      set_level(job, 0, 16, 3, 0, 8, 1);
      inner_grid(job, 64, 8);
      place_result(job);
      mem.arm_errors();
      mem.write_stall_at_burst = 3;
      mem.write_stall_cycles = 12000;
      run_job(job);
    endtask

`include "ill_tb_tests_errors.svh"

    // Reset in mid-traffic, an access in the first sys.cycle after it, then a checked job
    task test_reset_traffic();
      job_t job;
      job_ctx victim;
      logic [31:0] data;
      bit ok;
      longint reset_cycle;

      for (int round = 0; round < 2; round++) begin
        set_stage("job under traffic before reset", 400000);
        job = speckle_job(1024, 24, 1500, 300);
        set_level(job, 0, 32, 5, 0, 16, 2);
        inner_grid(job, 16, 8);
        place_result(job);
        mem.random_traffic(1);
        mem.w_ready_percent = 30;
        mem.read_latency_min = 20;
        mem.read_latency_max = 60;
        victim = new_job(job);
        submit_ok(victim);

        // Wait for reads in flight and a write burst part-sent
        for (int i = 0; i < 200000; i++) begin
          @(posedge sys.aclk);
          if ((mem.reads_outstanding >= 4) && mem.write_part_sent) break;
        end
        $display("[%0d] %s: reset with %0d reads outstanding and %0d write bursts open", sys.cycle, test_name,
                 mem.reads_outstanding, mem.open_write_bursts);
        check(mem.reads_outstanding > 0, "no read outstanding at reset");

        // A register read is under way when reset comes
        fork
          begin
            logic [31:0] status;
            bit read_ok;
            for (int i = 0; i < 4; i++) begin
              axil.read(`ILL_REG_STATUS, status, read_ok);
              if (!read_ok) break;
            end
          end
        join_none
        wait_cycles($urandom_range(0, 3));
        reset_cycle = sys.cycle;
        sys.aresetn <= 1'b0;
        repeat (4 + round * 10) @(posedge sys.aclk);
        sys.aresetn <= 1'b1;
        axil.read_now(`ILL_REG_ID, 1'b1, data, ok);
        check(ok && (data == `ILL_ID_VALUE), $sformatf("ID read in the first cycle after reset gave %h", data));
        forget_jobs();
        victim.closed_cycle = reset_cycle + 1;

        // Everything is back at its reset value
        reg_expect(`ILL_REG_STATUS, 32'hFFFF_FFFF, 0, "STATUS after reset");
        reg_expect(`ILL_REG_DONE_COUNT, 32'hFFFF_FFFF, 0, "DONE_COUNT after reset");
        reg_expect(`ILL_REG_COMPLETION, 32'hFFFF_FFFF, 0, "COMPLETION after reset");
        reg_expect(`ILL_REG_IRQ_STATUS, 32'hFFFF_FFFF, 0, "IRQ_STATUS after reset");
        reg_expect(`ILL_REG_IRQ_ENABLE, 32'hFFFF_FFFF, 0, "IRQ_ENABLE after reset");
        reg_expect(`ILL_REG_FRAME_A_LO, 32'hFFFF_FFFF, 0, "FRAME_A_LO after reset");
        reg_expect(`ILL_REG_LEVEL_KERNEL0, 32'hFFFF_FFFF, 0, "LEVEL0_KERNEL after reset");
        reg_write(`ILL_REG_IRQ_ENABLE, IRQ_DONE_ABORT);

        // A following job on the same frames
        mem.random_traffic(1);
        job.tag = next_tag++;
        place_result(job);
        run_job(job);
        check(victim.stray_writes == 0, $sformatf("%0d bytes of the reset job written after the reset",
                                                  victim.stray_writes));
      end

      // Reset during an entry check
      set_stage("reset during the entry check", 100000);
      job = speckle_job(128, 6, 100, 0);
      set_grid(job, 20, 20, 4, 1, 2, 2);
      place_result(job);
      stage_job(job);
      fork
        axil.write(`ILL_REG_SUBMIT, 1, ok);
        begin
          wait_cycles(2);
          sys.aresetn <= 1'b0;
          wait_cycles(2);
          sys.aresetn <= 1'b1;
        end
      join
      forget_jobs();
      wait_cycles(1);
      reg_expect(`ILL_REG_STATUS, 32'hFFFF_FFFF, 0, "STATUS after reset in the entry check");
      reg_write(`ILL_REG_IRQ_ENABLE, IRQ_DONE_ABORT);
      place_result(job);
      run_job(job);
    endtask

    // From the simulator's random start, the engine leaves reset clean and runs
    task test_random_start();
      job_t job;
      reg_expect(`ILL_REG_STATUS, 32'hFFFF_FFFF, 0, "STATUS from random start");
      reg_expect(`ILL_REG_DONE_COUNT, 32'hFFFF_FFFF, 0, "DONE_COUNT from random start");
      reg_expect(`ILL_REG_COMPLETION, 32'hFFFF_FFFF, 0, "COMPLETION from random start");
      reg_expect(`ILL_REG_JOB_CYCLES, 32'hFFFF_FFFF, 0, "JOB_CYCLES from random start");
      reg_expect(`ILL_REG_GRID_COUNT, 32'hFFFF_FFFF, 0, "GRID_COUNT from random start");
      job = speckle_job(256, 12, 400, 128);
      inner_grid(job, 10, 6);
      place_result(job);
      run_job(job);
    endtask

    // Peaks in the first, second, middle, next-to-last and last lateral rows, and in the first axial group
    task test_peak_rows();
      job_t job;
      job_ctx batch[$];
      int shifts[5] = '{-4, -3, 0, 3, 4};
      int first;
      int second;
      int middle;
      int penultimate;
      int last;
      int first_group;
      for (int i = 0; i < 10; i++) begin
        job = default_job();
        job.samples = 256;
        job.lines = 16;
        place_frames(job, 0, 6);
        void'(ste_mem_fill_pattern(PATTERN_RANDOM, int'($urandom), BMODE, job.frame_a - 6 * longint'(job.stride),
                                   job.stride, job.samples, job.lines + 12, BMODE ? 0 : 12000, 0, 0));
        shifted_copy(job, (i % 2 == 0) ? -21 : 13, shifts[i%5]);
        if (i < 5) set_level(job, 0, 8, 1, 0, 24, 4);
        else set_level(job, 0, 32, 3, 0, 24, 4);
        set_grid(job, 64, 16, 8, 5, 1, 6);
        place_result(job);
        batch.push_back(new_job(job));
        submit_ok(batch[i]);
      end
      wait_all(batch);
      first = 0;
      second = 0;
      middle = 0;
      penultimate = 0;
      last = 0;
      first_group = 0;
      foreach (batch[i]) begin
        first += batch[i].n_row_first;
        second += batch[i].n_row_second;
        middle += batch[i].n_row_middle;
        penultimate += batch[i].n_row_penultimate;
        last += batch[i].n_row_last;
        first_group += batch[i].n_first_group;
      end
      $display("[%0d] %s: peaks by row %0d %0d %0d %0d %0d, %0d in the first group", sys.cycle, test_name, first, second,
               middle, penultimate, last, first_group);
      check((first > 0) && (second > 0) && (middle > 0) && (penultimate > 0) && (last > 0) && (first_group > 0),
            "a directed peak row was not reached");
    endtask

    // Largest kernel and search on the largest frame, with enough kernels to fill the descriptor queue
    task test_large_fifo();
      job_t job;
      set_stage("make the largest frames", 1000);
      job = default_job();
      job.samples = `ILL_MAX_SAMPLES;
      job.lines = `ILL_MAX_LINES;
      place_frames(job, 0, 0);
      speckle(job, 2000, 256, -10000, 30);
      set_level(job, 0, `ILL_MAX_KA, `ILL_MAX_KL, 0, `ILL_MAX_SA, `ILL_MAX_SL);
      set_grid(job, 4000, 2, 33, 200, 1, 1);
      place_result(job);
      run_job(job);
    endtask

    task test_random_jobs(input int levels_lo, input int levels_hi, input int count);
      job_t job;
      job_t jobs[$];
      int levels;
      int done;
      done = 0;
      while (done < count) begin
        int batch_size;
        jobs.delete();
        batch_size = pick(1, 3);
        for (int i = 0; i < batch_size && done < count; i++) begin
          levels = pick(levels_lo, levels_hi);
          job = random_job(levels, 150000);
          random_speckle(job);
          place_result(job);
          jobs.push_back(job);
          done++;
        end
        mem.random_traffic(pick(0, 2));
        axil.gap_max = pick(0, 6);
        run_jobs(jobs);
      end
    endtask

    // Random backpressure on every channel with a fixed job
    task test_backpressure();
      job_t job;
      for (int i = 0; i < 3; i++) begin
        job = speckle_job(512, 14, 1000, -300);
        set_level(job, 0, 24, 3, 0, 20, 2);
        inner_grid(job, 20, 6);
        place_result(job);
        mem.random_traffic(2);
        if (i == 2) begin
          mem.b_valid_percent = 3;
          mem.r_valid_percent = 10;
        end
        run_job(job);
      end
    endtask

    // Multi-level jobs
    function job_t pyramid_job(input int samples, input int lines, input int tz_q8, input int tx_q8);
      job_t job;
      job = speckle_job(samples, lines, tz_q8, tx_q8);
      job.levels = LEVELS_MAX;
      if (LEVELS_MAX == 3) begin
        set_level(job, 0, 16, 5, 2, 16, 4);
        set_level(job, 1, 32, 5, 1, 8, 2);
        set_level(job, 2, 64, 5, 0, 4, 1);
      end else begin
        set_level(job, 0, 16, 5, 2, 16, 3);
        set_level(job, 1, 48, 5, 0, 6, 1);
      end
      return job;
    endfunction

    task test_multilevel();
      job_t jobs[$];
      job_t job;
      job_ctx ctx;
      job = pyramid_job(1024, 24, 20 * 256, 2 * 256);
      spread_grid(job, 16, 8, 40, 3);
      place_result(job);
      jobs.push_back(job);
      job = pyramid_job(512, 16, -30 * 256, -256);
      job.levels = 2;
      set_level(job, 0, 24, 3, 3, 8, 2);
      set_level(job, 1, 32, 3, 0, 4, 1);
      inner_grid(job, 12, 6);
      place_result(job);
      jobs.push_back(job);
      run_jobs(jobs);

      // A third level is refused by the bmode build
      if (BMODE) begin
        job = pyramid_job(512, 16, 0, 0);
        job.levels = 3;
        set_level(job, 2, 64, 5, 0, 4, 1);
        inner_grid(job, 8, 4);
        place_result(job);
        ctx = new_job(job);
        submit(ctx, `ILL_ENTRY_LEVEL_COUNT);
      end
    endtask

    // The reference job's shape, scaled down
    task test_reference_small();
      job_t job;
      job = pyramid_job(2048, 128, 40 * 256, 3 * 256);
      spread_grid(job, 16, 8, 120, 6);
      place_result(job);
      run_job(job);
    endtask

    // Coarse motion moves large fine kernels, clipped at the frame edge, wholly out of the frame
    task test_outside_window();
      job_t job;
      job_ctx batch[$];
      int empty;
      for (int i = 0; i < 2; i++) begin
        job = speckle_job(300, 12, (i == 0) ? 7 * 256 : -7 * 256, (i == 0) ? 330 : -330);
        job.levels = 2;
        set_level(job, 0, 8, 1, 1, 16, 2);
        set_level(job, 1, 256, 9, 0, 0, 0);
        set_grid(job, 40, 44, 6, 1, 3, 4);
        place_result(job);
        batch.push_back(new_job(job));
        submit_ok(batch[i]);
      end
      wait_all(batch);
      empty = batch[0].n_empty + batch[1].n_empty;
      check(empty > 0, "case not reached: no kernel has an empty window");
    endtask

`include "ill_tb_tests_targets.svh"

    // Reads and writes through one in-order queue, with the write channel slow
    task test_shared_queue();
      job_t job;
      job = pyramid_job(1024, 24, 12 * 256, 256);
      spread_grid(job, 48, 6, 40, 3);
      place_result(job);
      mem.shared_queue = 1'b1;
      mem.random_traffic(0);
      mem.read_latency_min = 10;
      mem.read_latency_max = 30;
      mem.w_ready_percent = 20;
      mem.b_delay_min = 20;
      mem.b_delay_max = 60;
      $display("%s: memory: %s", test_name, mem.traffic_text());
      run_job(job);
      $display("%s: %0d read bursts queued behind a write burst, read data held %0d cycles and write data %0d cycles by the queue",
               test_name, mem.reads_behind_writes, mem.read_cycles_held, mem.write_cycles_held);
      check(mem.reads_behind_writes > 0, "case not reached: no read burst queued behind a write burst");
    endtask

`include "ill_tb_tests_strain.svh"
`include "ill_tb_tests_peak.svh"
`include "ill_tb_tests_bmode.svh"
`include "ill_tb_tests_regs.svh"
`include "ill_tb_tests_dma.svh"
`include "ill_tb_tests_geom.svh"
`include "ill_tb_tests_fits.svh"

    // ------------------------------------------------------------------
    // Run the selected test

    task run_test();
      case (test_name)
        "smoke": test_smoke();
        "register_access": test_register_access();
        "register_roles": test_register_roles();
        "irq": test_irq();
        "entry_rules": test_entry_rules();
        "queue_full": test_queue_full();
        "halt_flush": test_halt_flush();
        "kernel_one_line": test_kernel_one_line();
        "kernel_limits": test_kernel_limits();
        "search_limits": test_search_limits();
        "decimation": test_decimation();
        "edge_clip": test_edge_clip();
        "zero_energy": test_zero_energy();
        "identical_frames": test_identical_frames();
        "exact_ties": test_exact_ties();
        "largest_frame": test_largest_frame();
        "back_to_back": test_back_to_back();
        "single_lag": test_single_lag();
        "stall_small_groups": test_stall_small_groups();
        "write_stall_long": test_write_stall_long();
        "read_error": test_read_error();
        "write_error": test_write_error();
        "write_error_presented": test_write_error_presented();
        "error_range": test_error_range();
        "reset_traffic": test_reset_traffic();
        "random_start": test_random_start();
        "peak_rows": test_peak_rows();
        "large_fifo": test_large_fifo();
        "backpressure": test_backpressure();
        "random_jobs": test_random_jobs(1, 1, 8);
        "multilevel": test_multilevel();
        "reference_small": test_reference_small();
        "outside_window": test_outside_window();
        "random_multilevel": test_random_jobs(2, LEVELS_MAX, 6);
        "reference_job": test_reference_job();
        "accuracy_rtl": test_accuracy_rtl();
        "tracking_rtl": test_tracking_rtl(1'b0);
        "tracking_rtl_sized": test_tracking_rtl(1'b1);
        "shared_queue": test_shared_queue();
        "strain_windows": test_strain_windows();
        default: begin
          bit found;
          run_peak_test(found);
          if (!found) run_bmode_test(found);
          if (!found) run_error_test(found);
          if (!found) run_regs_test(found);
          if (!found) run_dma_test(found);
          if (!found) run_geom_test(found);
          if (!found) run_fits_test(found);
          if (!found) begin
            failed++;
            $error("unknown test '%s'", test_name);
          end
        end
      endcase
    endtask

    task main();
      sys.aresetn = 1'b0;
      fork
        watchdog();
        reset_irq_check();
      join_none
      if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
      if ($value$plusargs("SEED=%d", seed)) begin
        void'($urandom(seed));
      end else begin
        seed = int'($urandom);
      end
      if (!$value$plusargs("WATCHDOG_SCALE=%d", watchdog_scale)) watchdog_scale = 1;
      $display("%s: %s build, seed %0d", test_name, BMODE ? "bmode" : "rf", seed);
      ste_mem_clear();

      set_stage("reset", 1000);
      repeat (8) @(posedge sys.aclk);
      sys.aresetn <= 1'b1;
      @(posedge sys.aclk);
      start_engine();
      set_stage("run", 0);

      run_test();

      set_stage("drain", 5000);
      wait_cycles(200);
      check_finished();
      check(active.size() == 0, $sformatf("%0d jobs never completed", active.size()));
      report_and_finish();
    endtask

  endclass

endpackage

module ill_tb_tests (
    ill_tb_sys sys,
    ill_tb_axil axil
);
  import ill_tb_pkg::*;
  import ill_tb_env_pkg::*;

  ill_tb_env env;

  initial begin
    env = new(sys, axil, mem_ctrl);
    env.main();
  end

endmodule
