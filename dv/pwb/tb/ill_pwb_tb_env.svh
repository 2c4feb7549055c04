// Job placement, submission, records and the watchdog

  string test_name = "smoke";
  int seed = 1;
  int watchdog_scale = 1;
  string stage = "start";
  longint unsigned stage_deadline = 0;
  bit finishing = 1'b0;

  longint unsigned next_free = 40'h01_0000_0000;
  int next_tag = 1;
  int done_count = 0;

  // Cover points of this run, printed at the end
  int covered[string];

  function automatic void cover_point(string name);
    if (covered.exists(name)) covered[name]++;
    else covered[name] = 1;
  endfunction

  // Watchdog
  function automatic void set_stage(string name, longint unsigned budget);
    stage = name;
    stage_deadline = (budget == 0) ? 0 : cycle + budget * watchdog_scale;
    $display("[%0d] %s: %s", cycle, test_name, name);
  endfunction

  always @(posedge aclk) begin
    if (stage_deadline != 0 && cycle > stage_deadline && !finishing) begin
      fail($sformatf({"watchdog: stage '%s' ran past its budget, the block hangs with %0d reads ",
                      "and %0d writes outstanding, last memory traffic at cycle %0d"}, stage,
                     u_mem.reads_outstanding, u_mem.writes_outstanding, u_mem.last_traffic_cycle));
      report_and_finish();
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge aclk);
  endtask

  // Reset the block and the memory together
  task automatic reset_block(int cycles);
    @(posedge aclk);
    aresetn <= 1'b0;
    wait_cycles(cycles);
    aresetn <= 1'b1;
    @(posedge aclk);
  endtask

  // Memory layout: every region starts on a fresh page above 4 GB
  function automatic longint unsigned allocate(longint unsigned bytes);
    longint unsigned addr;
    addr = next_free;
    next_free = (next_free + bytes + 8191) & ~longint'(4095);
    return addr;
  endfunction

  function automatic pwb_job new_job();
    pwb_job job;
    job = new(32'hB000_0000 + next_tag);
    next_tag++;
    job.data_seed = seed * 1000 + next_tag;
    return job;
  endfunction

  // Place the channel data, a guarded output region and the descriptor
  task automatic place(pwb_job job, int channel_offset = -1, int guard = 256);
    longint unsigned region;
    if (job.line_stride == 0) job.line_stride = 2 * job.samples + 32 * $urandom_range(2, 0);
    if (job.angle_stride == 0) job.angle_stride = 128 * job.line_stride + 16 * $urandom_range(3, 0);
    if (job.out_stride == 0) job.out_stride = 2 * job.rows + 2 * $urandom_range(8, 0);
    if (channel_offset < 0) channel_offset = 2 * $urandom_range(7, 0);
    job.ch_base = allocate(job.channel_bytes() + channel_offset) + channel_offset;
    fill_channels(job);
    region = allocate(job.output_bytes() + 2 * guard + 16);
    pwb_tb_mem_fill_random(region, job.output_bytes() + 2 * guard + 16, job.data_seed);
    job.out_base = region + guard + 2 * $urandom_range(7, 0);
    job.desc_addr = allocate(`ILL_PWB_DESC_BYTES);
    job.write_descriptor();
  endtask

  task automatic fill_channels(pwb_job job);
    int status;

    // Leave no data for fields the generator cannot take; such jobs are illegal
    if (job.samples < 64 || job.samples > 8192 || job.pitch16 < 16 || job.pitch16 > 64 ||
        job.angles < 1 || job.angles > 16)
      return;
    pwb_tb_chan_begin(job.data_seed, job.pitch16, job.samples, job.t0);
    for (int a = 0; a < job.angles && a < 16; a++) pwb_tb_chan_angle(job.theta[a]);
    case (job.kind)
      DATA_SPECKLE: begin
        pwb_tb_chan_shape(4.0, 0.5, job.snr_db);
        pwb_tb_chan_speckle(400, -8.0, 127.0 * job.pitch16 / 16.0 + 8.0, 0.0,
                            job.samples / 2.0 + 8.0);
      end
      DATA_POINTS: pwb_tb_chan_shape(4.0, 0.7, job.snr_db);
      DATA_PLANE: begin
        pwb_tb_chan_shape(4.0, 0.5, job.snr_db);
        pwb_tb_chan_plane(job.samples / 4.0, 1.0);
      end
      DATA_NOISE: pwb_tb_chan_shape(4.0, 0.01, 0.0);
      DATA_FULL_SCALE: begin
        pwb_tb_chan_shape(4.0, 1.0, job.snr_db);
        pwb_tb_chan_speckle(2000, -8.0, 127.0 * job.pitch16 / 16.0 + 8.0, 0.0,
                            job.samples / 2.0 + 8.0);
      end
      default: ;
    endcase
    status = pwb_tb_chan_write(job.ch_base, job.line_stride, job.angle_stride);
    check(status == 0, $sformatf("channel data of job 0x%08x could not be generated", job.tag));
  endtask

  // Run the model on the job as it lies in memory
  function automatic void expect_job(pwb_job job);
    job.handle = pwb_tb_job_add(job.desc_addr);
    check(job.handle >= 0, $sformatf("the model could not run job 0x%08x", job.tag));
    job.code = pwb_tb_job_code(job.handle);
    job.saturated = pwb_tb_job_saturated(job.handle);
    job.bands = (job.code == 0) ? pwb_tb_job_bands(job.handle) : 0;
    job.first_rows = (job.code == 0) ? pwb_tb_job_band_rows(job.handle, 0) : 0;
    $display("[%0d] job 0x%08x: %s", cycle, job.tag, job.describe());
    $display("[%0d] job 0x%08x: model code %0d, %0d bands, first band %0d rows, %0d saturated",
             cycle, job.tag, job.code, job.bands, job.first_rows, job.saturated);
    if (job.code == 0 && job.bands == 1) cover_point("job_one_band");
    if (job.code == 0 && job.bands > 1) cover_point("job_several_bands");
    if (job.code == 0 && job.first_rows == 1) cover_point("band_of_one_row");
    if (job.saturated > 0) cover_point("saturation");
  endfunction

  // Rough cycle budget of one job
  function automatic longint unsigned job_budget(pwb_job job);
    longint unsigned rows;
    longint unsigned fills;
    if (job.code != 0) return 20000;
    rows = longint'(job.angles) * ((job.columns + 1) / 2 + 1) * job.rows;
    fills = longint'(job.bands) * job.angles * 128 * 70;
    return 8 * (rows + fills) + 50000;
  endfunction

  // Register access
  task automatic reg_write(bit [11:0] addr, bit [31:0] data, bit no_delay = 1'b0);
    u_axil.write(addr, data, 4'hF, no_delay);
  endtask

  task automatic reg_read(bit [11:0] addr, output bit [31:0] data, input bit no_delay = 1'b0);
    u_axil.read(addr, data, no_delay);
  endtask

  function automatic string status_text(bit [31:0] status);
    return $sformatf("busy %0d halted %0d checking %0d queued %0d records %0d submit %0d", status[0],
                     status[1], status[2], status[7:4], status[11:8], status[13:12]);
  endfunction

  // Submit one job and check the submit code
  task automatic submit(pwb_job job, int expected_code = `ILL_PWB_SUBMIT_OK,
                        bit no_delay = 1'b0);
    bit [31:0] value;
    reg_write(`ILL_PWB_REG_SUBMIT_HI, {24'd0, job.desc_addr[39:32]}, no_delay);
    reg_write(`ILL_PWB_REG_SUBMIT_LO, job.desc_addr[31:0], no_delay);
    reg_read(`ILL_PWB_REG_SUBMIT_LO, value, no_delay);
    check(value[1:0] == expected_code,
          $sformatf("submit of job 0x%08x at 0x%010x: code %0d, expected %0d", job.tag,
                    job.desc_addr, value[1:0], expected_code));
    check(value[31:2] == '0, $sformatf("SUBMIT_LO reads 0x%08x, unused bits set", value));
    $display("[%0d] submitted job 0x%08x at 0x%010x, code %0d", cycle, job.tag, job.desc_addr,
             value[1:0]);
    if (value[1:0] == `ILL_PWB_SUBMIT_FULL) cover_point("submit_full");
    if (value[1:0] == `ILL_PWB_SUBMIT_ALIGN) cover_point("submit_misaligned");
  endtask

  // Wait until count records are held, by the interrupt or by polling
  task automatic wait_records(int count, longint unsigned budget, bit use_irq = 1'b0);
    bit [31:0] status;
    set_stage($sformatf("waiting for %0d completion records", count), budget);
    if (use_irq) reg_write(`ILL_PWB_REG_IRQ_ENABLE, 32'h1);
    forever begin
      if (use_irq) begin
        while (!irq) @(posedge aclk);
        reg_write(`ILL_PWB_REG_IRQ_STATUS, 32'h1);
      end else begin
        wait_cycles(100 + $urandom_range(100, 0));
      end
      reg_read(`ILL_PWB_REG_STATUS, status);
      if (status[11:8] >= count) break;
    end
    if (use_irq) begin
      reg_write(`ILL_PWB_REG_IRQ_ENABLE, 32'h0);
      cover_point("wait_by_irq");
    end
  endtask

  // Wait until no job runs or waits
  task automatic wait_idle(longint unsigned budget);
    bit [31:0] status;
    set_stage("waiting for the queue to empty", budget);
    do begin
      wait_cycles(50);
      reg_read(`ILL_PWB_REG_STATUS, status);
    end while (status[0] || status[7:4] != 0);
  endtask

  // Take the oldest record and check it against the job
  task automatic pop_record(pwb_job job, bit expect_error = 1'b0);
    bit [31:0] tag;
    bit [31:0] status;
    bit [31:0] saturated;
    bit [31:0] busy;
    bit [31:0] cycles;
    bit [31:0] count;
    int code;
    reg_read(`ILL_PWB_REG_COMP_TAG, tag);
    reg_read(`ILL_PWB_REG_COMP_STATUS, status);
    reg_read(`ILL_PWB_REG_COMP_SATURATED, saturated);
    reg_read(`ILL_PWB_REG_COMP_CYCLES, cycles);
    reg_read(`ILL_PWB_REG_COMP_BUSY, busy);
    code = status[3:0];
    $display("[%0d] record: tag 0x%08x code %0d resp %0d write %0d saturated %0d cycles %0d busy %0d",
             cycle, tag, code, status[5:4], status[6], saturated, cycles, busy);
    check(status[31], $sformatf("no completion record held for job 0x%08x", job.tag));

    // An error on the descriptor read leaves the tag unknown, and the record shows zero
    if (expect_error && !u_mem.error_write && u_mem.error_addr >= job.desc_addr &&
        u_mem.error_addr < job.desc_addr + `ILL_PWB_DESC_BYTES) begin
      check(tag == 0, $sformatf("record tag 0x%08x after a descriptor read error, expected 0", tag));
      cover_point("descriptor_read_error");
    end else begin
      check(tag == job.tag, $sformatf("record tag 0x%08x, expected 0x%08x", tag, job.tag));
    end
    check(status[30:7] == '0, $sformatf("COMP_STATUS 0x%08x has unused bits set", status));
    if (expect_error) begin
      check(code == `ILL_PWB_CODE_ABORTED,
            $sformatf("job 0x%08x: code %0d, expected 15 after an error response", job.tag, code));
      check(status[5:4] == u_mem.error_resp && status[6] == u_mem.error_write,
            $sformatf("job 0x%08x: error response %0d write %0d, expected %0d write %0d", job.tag,
                      status[5:4], status[6], u_mem.error_resp, u_mem.error_write));
      check(saturated == 0, $sformatf("aborted job 0x%08x: saturation count %0d, expected 0",
                                      job.tag, saturated));
      job.aborted = 1'b1;
      pwb_tb_job_abort(job.handle);
    end else begin
      check(code == job.code,
            $sformatf("job 0x%08x: code %0d, expected %0d (%s)", job.tag, code, job.code,
                      job.describe()));
      check(status[6:4] == '0, $sformatf("job 0x%08x: error fields set, status 0x%08x", job.tag,
                                         status));
      check(saturated == job.saturated,
            $sformatf("job 0x%08x: saturation count %0d, expected %0d", job.tag, saturated,
                      job.saturated));
      if (job.code == 0) begin
        longint unsigned rows;
        rows = longint'(job.angles) * pwb_tb_job_passes(job.handle) * job.rows;
        check(busy == rows,
              $sformatf("job 0x%08x: COMP_BUSY %0d, expected %0d rows taken", job.tag, busy,
                        rows));
        check(cycles >= busy, $sformatf("job 0x%08x: COMP_CYCLES %0d below COMP_BUSY %0d",
                                        job.tag, cycles, busy));
      end else begin
        check(busy == 0, $sformatf("illegal job 0x%08x: COMP_BUSY %0d", job.tag, busy));
        cover_point($sformatf("entry_code_%0d", job.code));
      end
    end
    reg_write(`ILL_PWB_REG_CTRL, 32'h1 << `ILL_PWB_CTRL_POP);
    done_count++;

    // Jobs queued behind may complete meanwhile, so the count may run ahead of the records taken
    reg_read(`ILL_PWB_REG_DONE_COUNT, count);
    check(count >= done_count, $sformatf("DONE_COUNT %0d, at least %0d records were taken", count,
                                         done_count));
  endtask

  // Once the queue is empty, DONE_COUNT equals the records taken
  task automatic check_done_count();
    bit [31:0] count;
    reg_read(`ILL_PWB_REG_DONE_COUNT, count);
    check(count == done_count, $sformatf("DONE_COUNT %0d, expected %0d", count, done_count));
  endtask

  // Check the plan registers of the last accepted job
  task automatic check_bands(pwb_job job);
    bit [31:0] value;
    reg_read(`ILL_PWB_REG_BANDS, value);
    check(value[12:0] == job.first_rows && value[28:16] == job.bands,
          $sformatf("job 0x%08x: BANDS shows %0d bands of %0d rows first, expected %0d and %0d",
                    job.tag, value[28:16], value[12:0], job.bands, job.first_rows));
  endtask

  // Compare memory with the snapshot and the model's frames
  function automatic void check_memory(string when);
    int mismatches;
    mismatches = pwb_tb_check_memory(MISMATCH_LIMIT);
    check(mismatches == 0, $sformatf("%s: %0d memory bytes differ from the model", when, mismatches));
    if (mismatches == 0) $display("[%0d] %s: memory matches the model", cycle, when);
  endfunction

  // Place, submit and check a list of jobs that run back to back
  task automatic run_jobs(pwb_job jobs[$], bit use_irq = 1'b0);
    longint unsigned budget;
    budget = 0;
    foreach (jobs[i]) begin
      if (jobs[i].desc_addr == 0) place(jobs[i]);
    end
    pwb_tb_mem_snapshot();
    foreach (jobs[i]) begin
      expect_job(jobs[i]);
      budget += job_budget(jobs[i]);
    end
    for (int first = 0; first < jobs.size(); first += 8) begin
      int last;
      last = (first + 8 < jobs.size()) ? first + 8 : jobs.size();
      for (int i = first; i < last; i++) submit(jobs[i]);
      for (int i = first; i < last; i++) begin
        wait_records(1, budget, use_irq);
        pop_record(jobs[i]);
      end
    end
    if (jobs.size() > 0) check_bands(jobs[jobs.size()-1]);
    check_done_count();
    check_memory($sformatf("after %0d jobs", jobs.size()));
    pwb_tb_job_clear();
    set_stage("jobs checked", 0);
  endtask

  task automatic run_job(pwb_job job, bit use_irq = 1'b0);
    pwb_job jobs[$];
    jobs.push_back(job);
    run_jobs(jobs, use_irq);
  endtask

  // A small legal job with speckle
  function automatic pwb_job small_job();
    pwb_job job;
    job = new_job();
    job.samples = 512;
    job.columns = 4;
    job.rows = 16;
    job.first_row = 200;
    job.pitch16 = 32;
    job.x_first16 = 60 * 32;
    job.fnum16 = 24;
    job.amin = 4;
    job.shift = 2;
    job.hann_apod();
    job.spread_angles(1, 0.0);
    job.steer();
    return job;
  endfunction

  // End the test with its verdict
  task automatic report_and_finish();
    string names;
    finishing = 1'b1;
    names = "";
    foreach (covered[name]) names = {names, " ", name};
    $display("%s: cover points hit:%s", test_name, names);
    $display("%s: %0d memory reads, %0d writes, %0d zero-strobe beats, at most %0d reads and %0d writes outstanding",
             test_name, u_mem.read_bursts, u_mem.write_bursts, u_mem.zero_strobe_beats,
             u_mem.max_reads_outstanding, u_mem.max_writes_outstanding);
    if (failures == 0) begin
      $display("%s: seed %0d, PASS", test_name, seed);
      $display("1 passed, 0 failed");
    end else begin
      $display("%s: seed %0d, FAIL (%0d failures, the first ones above)", test_name, seed, failures);
      $display("0 passed, 1 failed");
      $error("%s failed", test_name);
    end
    $finish;
  endtask
