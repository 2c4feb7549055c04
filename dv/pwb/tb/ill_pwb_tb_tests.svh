// Beamformer top-level tests

  // Model alone: a point target images at its own column and row
  task automatic test_model_point();
    pwb_job job;
    real x;
    real z;
    int peak;
    int peak_column;
    int peak_row;
    int column;
    int row;
    set_stage("model point target", 0);
    job = small_job();
    job.kind = DATA_POINTS;
    job.columns = 21;
    job.rows = 81;
    job.first_row = 160;
    job.x_first16 = 54 * 32;
    job.samples = 1024;
    job.shift = 6;
    job.steer();
    x = (job.x_first16 + 10 * job.pitch16) / 16.0;
    z = (job.first_row + 40) / 2.0;
    job.line_stride = 2 * job.samples;
    job.angle_stride = 128 * job.line_stride;
    job.out_stride = 2 * job.rows;
    job.ch_base = allocate(job.channel_bytes());
    job.out_base = allocate(job.output_bytes());
    job.desc_addr = allocate(`ILL_PWB_DESC_BYTES);
    pwb_tb_chan_begin(job.data_seed, job.pitch16, job.samples, job.t0);
    pwb_tb_chan_angle(0.0);
    pwb_tb_chan_shape(4.0, 0.7, 100.0);
    pwb_tb_chan_target(x, z, 1.0);
    check(pwb_tb_chan_write(job.ch_base, job.line_stride, job.angle_stride) == 0,
          "channel data could not be generated");
    job.write_descriptor();
    expect_job(job);
    check(job.code == 0, $sformatf("point target job is illegal, code %0d", job.code));

    // Find the strongest pixel; by hand it lies at column 10, row first_row + 40
    peak = -1;
    for (int c = 0; c < job.columns; c++) begin
      for (int r = 0; r < job.rows; r++) begin
        int value;
        value = pwb_tb_job_pixel(job.handle, c, r);
        if (value < 0) value = -value;
        if (value > peak) begin
          peak = value;
          peak_column = c;
          peak_row = r;
        end
      end
    end
    column = 10;
    row = 40;
    $display("[%0d] target at x %0.2f z %0.2f: peak %0d at column %0d row %0d, expected column %0d row %0d",
             cycle, x, z, peak, peak_column, job.first_row + peak_row, column,
             job.first_row + row);
    check(peak > 0, "the point target images to zero");
    check(peak_column == column, $sformatf("peak in column %0d, expected %0d", peak_column, column));
    check(peak_row >= row - 3 && peak_row <= row + 3,
          $sformatf("peak at row %0d, expected %0d within 3 rows (the pulse spans a few rows)",
                    job.first_row + peak_row, job.first_row + row));
    check(pwb_tb_read_check(job.desc_addr, 16) == 1, "the read rule refuses the descriptor");
    check(pwb_tb_read_check(job.out_base, 1) < 0, "the read rule accepts the output region");
    pwb_tb_job_clear();
  endtask

  task automatic test_smoke();
    run_job(small_job(), 1'b1);
  endtask

  // Registers
  task automatic test_register_map();
    bit [31:0] value;
    bit [31:0] original;
    bit [11:0] offsets[$];
    pwb_job job;
    set_stage("reset values", 200000);
    offsets = '{12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h018, 12'h01C, 12'h020,
                12'h024, 12'h028, 12'h02C, 12'h030, 12'h034, 12'h038, 12'h03C, 12'h040, 12'h044,
                12'h048, 12'h04C};
    foreach (offsets[i]) begin
      bit [31:0] expected;
      reg_read(offsets[i], value);
      expected = (offsets[i] == `ILL_PWB_REG_ID) ? `ILL_PWB_ID_VALUE :
          (offsets[i] == `ILL_PWB_REG_VERSION) ? `ILL_PWB_VERSION_VALUE : 32'h0;
      check(value == expected, $sformatf("register 0x%03x resets to 0x%08x, expected 0x%08x",
                                         offsets[i], value, expected));
    end

    // Address bits 1:0 are not decoded
    for (int low = 1; low < 4; low++) begin
      reg_read(`ILL_PWB_REG_ID | low, value);
      check(value == `ILL_PWB_ID_VALUE, $sformatf("ID at offset %0d reads 0x%08x", low, value));
    end

    set_stage("unlisted offsets", 200000);
    for (int offset = 'h050; offset < 'h1000; offset += (offset < 'h100) ? 4 : 'h7C) begin
      reg_write(offset, $urandom);
      reg_read(offset, value);
      check(value == 0, $sformatf("unlisted offset 0x%03x reads 0x%08x", offset, value));
    end
    for (int i = 0; i < offsets.size(); i++) begin
      reg_read(offsets[i], value);
      if (offsets[i] == `ILL_PWB_REG_ID) check(value == `ILL_PWB_ID_VALUE, "ID changed");
    end

    set_stage("read-only registers", 200000);
    foreach (offsets[i]) begin
      if (offsets[i] inside {`ILL_PWB_REG_CTRL, `ILL_PWB_REG_SUBMIT_LO, `ILL_PWB_REG_SUBMIT_HI,
                             `ILL_PWB_REG_IRQ_STATUS, `ILL_PWB_REG_IRQ_ENABLE}) continue;
      reg_read(offsets[i], original);
      reg_write(offsets[i], ~original);
      reg_read(offsets[i], value);
      check(value == original, $sformatf("read-only register 0x%03x changed from 0x%08x to 0x%08x",
                                       offsets[i], original, value));
    end

    set_stage("read-write registers", 200000);
    reg_write(`ILL_PWB_REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    reg_read(`ILL_PWB_REG_IRQ_ENABLE, value);
    check(value == 32'hF, $sformatf("IRQ_ENABLE reads 0x%08x after all ones", value));
    reg_write(`ILL_PWB_REG_IRQ_ENABLE, 32'h5);
    reg_read(`ILL_PWB_REG_IRQ_ENABLE, value);
    check(value == 32'h5, $sformatf("IRQ_ENABLE reads 0x%08x after 0x5", value));
    reg_write(`ILL_PWB_REG_IRQ_ENABLE, 32'h0);
    reg_write(`ILL_PWB_REG_SUBMIT_HI, 32'hFFFF_FFA5);
    reg_read(`ILL_PWB_REG_SUBMIT_HI, value);
    check(value == 32'hA5, $sformatf("SUBMIT_HI reads 0x%08x after 0xFFFFFFA5", value));
    reg_write(`ILL_PWB_REG_SUBMIT_HI, 32'h0);
    reg_write(`ILL_PWB_REG_CTRL, 32'h0);
    reg_read(`ILL_PWB_REG_CTRL, value);
    check(value == 0, $sformatf("CTRL reads 0x%08x", value));

    set_stage("POP of an empty FIFO", 200000);
    reg_write(`ILL_PWB_REG_CTRL, 32'h1 << `ILL_PWB_CTRL_POP);
    reg_read(`ILL_PWB_REG_STATUS, value);
    check(value[11:8] == 0, $sformatf("POP of an empty FIFO: %s", status_text(value)));
    reg_read(`ILL_PWB_REG_COMP_STATUS, value);
    check(value == 0, $sformatf("COMP_STATUS 0x%08x with no record", value));

    set_stage("misaligned submit, refused cause and W1C", 200000);
    job = small_job();
    place(job);
    reg_write(`ILL_PWB_REG_SUBMIT_HI, {24'd0, job.desc_addr[39:32]});
    for (int low = 1; low < 16; low += 7) begin
      reg_write(`ILL_PWB_REG_SUBMIT_LO, job.desc_addr[31:0] + low);
      reg_read(`ILL_PWB_REG_SUBMIT_LO, value);
      check(value == `ILL_PWB_SUBMIT_ALIGN,
            $sformatf("submit at offset %0d: SUBMIT_LO 0x%08x, expected code 2", low, value));
      reg_read(`ILL_PWB_REG_STATUS, value);
      check(value[13:12] == `ILL_PWB_SUBMIT_ALIGN && value[7:4] == 0,
            $sformatf("after a misaligned submit: %s", status_text(value)));
    end
    cover_point("submit_misaligned");
    reg_read(`ILL_PWB_REG_IRQ_STATUS, value);
    check(value == (32'h1 << `ILL_PWB_IRQ_REFUSED),
          $sformatf("IRQ_STATUS 0x%08x after a refused submit", value));
    check(!irq, "irq high with no cause enabled");
    reg_write(`ILL_PWB_REG_IRQ_ENABLE, 32'h1 << `ILL_PWB_IRQ_REFUSED);
    wait_cycles(3);
    check(irq, "irq low with the refused cause set and enabled");
    reg_write(`ILL_PWB_REG_IRQ_STATUS, 32'h0);
    reg_read(`ILL_PWB_REG_IRQ_STATUS, value);
    check(value == (32'h1 << `ILL_PWB_IRQ_REFUSED), "writing 0 cleared IRQ_STATUS");
    reg_write(`ILL_PWB_REG_IRQ_STATUS, 32'hB);
    reg_read(`ILL_PWB_REG_IRQ_STATUS, value);
    check(value == (32'h1 << `ILL_PWB_IRQ_REFUSED), "writing 1 to other causes cleared refused");
    reg_write(`ILL_PWB_REG_IRQ_STATUS, 32'h1 << `ILL_PWB_IRQ_REFUSED);
    reg_read(`ILL_PWB_REG_IRQ_STATUS, value);
    check(value == 0, $sformatf("IRQ_STATUS 0x%08x after its W1C", value));
    wait_cycles(3);
    check(!irq, "irq still high after the cause was cleared");
    reg_write(`ILL_PWB_REG_IRQ_ENABLE, 32'h0);

    set_stage("submit code 0, record and counters", 200000);
    pwb_tb_mem_snapshot();
    expect_job(job);
    submit(job);
    reg_read(`ILL_PWB_REG_STATUS, value);
    check(value[13:12] == 0, $sformatf("after an accepted submit: %s", status_text(value)));
    wait_records(1, job_budget(job));
    reg_read(`ILL_PWB_REG_IRQ_STATUS, value);
    check(value == ((32'h1 << `ILL_PWB_IRQ_DONE) | (32'h1 << `ILL_PWB_IRQ_IDLE)),
          $sformatf("IRQ_STATUS 0x%08x after one job, expected done and idle", value));
    reg_read(`ILL_PWB_REG_FILL_CYCLES, value);
    check(value > 0, "FILL_CYCLES is zero after a job that read channel data");
    pop_record(job);
    check_bands(job);
    check_memory("after the register job");
    pwb_tb_job_clear();
    reg_read(`ILL_PWB_REG_STATUS, value);
    check(value[11:0] == 0, $sformatf("after POP: %s", status_text(value)));
    reg_read(`ILL_PWB_REG_COMP_TAG, value);
    check(value == 0, $sformatf("COMP_TAG 0x%08x with no record", value));
  endtask

  // Geometry
  task automatic test_one_angle();
    pwb_job job;
    job = small_job();
    job.spread_angles(1, 12.0);
    job.theta[0] = 12.0;
    job.steer();
    run_job(job);
  endtask

  task automatic test_sixteen_angles();
    pwb_job job;
    job = small_job();
    job.samples = 256;
    job.rows = 8;
    job.columns = 2;
    job.first_row = 120;
    job.spread_angles(16, 15.0);
    job.steer();
    cover_point("sixteen_angles");
    run_job(job);
  endtask

  task automatic test_one_column();
    pwb_job job;
    job = small_job();
    job.columns = 1;
    job.rows = 40;
    job.spread_angles(2, 6.0);
    job.steer();
    run_job(job);
  endtask

  task automatic test_odd_columns();
    pwb_job job;
    job = small_job();
    job.columns = 7;
    job.spread_angles(2, 5.0);
    job.steer();
    run_job(job);
  endtask

  task automatic test_q2();
    pwb_job jobs[$];
    for (int columns = 5; columns <= 8; columns += 3) begin
      pwb_job job;
      job = small_job();
      job.q = 2;
      job.columns = columns;
      job.spread_angles(2, 8.0);
      job.steer();
      jobs.push_back(job);
    end
    run_jobs(jobs);
  endtask

  // Largest pitch with row_a and col_a at their bounds, both signs
  task automatic test_pitch_steering();
    pwb_job jobs[$];
    for (int sign = -1; sign <= 1; sign += 2) begin
      pwb_job job;
      job = small_job();
      job.pitch16 = 64;
      job.x_first16 = 20 * 64;
      job.columns = 3;
      job.rows = 12;
      job.samples = 2048;
      job.spread_angles(2, 20.0);
      job.steer();
      job.row_a[0] = `ILL_PWB_ROW_A_MAX;
      job.col_a[0] = sign * (64 <<< 18);
      job.row_a[1] = 0;
      job.col_a[1] = -sign * (64 <<< 18);
      jobs.push_back(job);
    end
    run_jobs(jobs);
  endtask

  // Bands of one row: a job of one row, and a last band of one row
  task automatic test_one_row_bands();
    pwb_job jobs[$];
    pwb_job job;
    job = small_job();
    job.rows = 1;
    jobs.push_back(job);
    job = small_job();
    job.pitch16 = 64;
    job.columns = 63;
    job.x_first16 = 0;
    job.fnum16 = 8;
    job.amin = 64;
    job.first_row = 0;
    job.rows = 17;
    job.samples = 2048;
    job.row_a[0] = `ILL_PWB_ROW_A_MAX;
    job.col_a[0] = 16738000;
    job.origin[0] = 0;
    jobs.push_back(job);
    run_jobs(jobs);
    check(jobs[1].bands == 2 && jobs[1].first_rows == 16,
          $sformatf("the second job has %0d bands and %0d rows first, meant to end in a band of one row",
                    jobs[1].bands, jobs[1].first_rows));
    cover_point("band_of_one_row");
  endtask

  task automatic test_largest_bands();
    pwb_job job;
    job = small_job();
    job.columns = 1;
    job.pitch16 = 16;
    job.x_first16 = 60 * 16;
    job.fnum16 = 64;
    job.amin = 1;
    job.first_row = 4096;
    job.rows = 4096;
    job.samples = 8192;
    job.steer();
    run_job(job);
    check(job.first_rows > 256, $sformatf("the first band has only %0d rows", job.first_rows));
  endtask

  task automatic test_samples_64();
    pwb_job job;
    job = small_job();
    job.samples = 64;
    job.first_row = 0;
    job.rows = 24;
    job.x_first16 = 2 * 32;
    job.spread_angles(2, 10.0);
    job.steer();
    run_job(job);
  endtask

  task automatic test_samples_8192();
    pwb_job job;
    job = small_job();
    job.samples = 8192;
    job.first_row = 7000;
    job.rows = 24;
    job.columns = 2;
    job.steer();
    run_job(job);
  endtask

  // Bands reaching before sample 0 (t0 > 0) and past Ns - 1, steered
  task automatic test_band_edges();
    pwb_job jobs[$];
    pwb_job job;
    job = small_job();
    job.t0 = 64 * 300;
    job.first_row = 0;
    job.rows = 40;
    job.spread_angles(3, 18.0);
    job.steer();
    jobs.push_back(job);
    job = small_job();
    job.samples = 600;
    job.first_row = 1000;
    job.rows = 30;
    job.spread_angles(3, 18.0);
    job.steer();
    jobs.push_back(job);
    run_jobs(jobs);
  endtask

  // Queue
  task automatic test_back_to_back();
    pwb_job jobs[$];
    for (int i = 0; i < 6; i++) begin
      pwb_job job;
      job = small_job();
      job.columns = 1 + 3 * i % 7;
      job.rows = 4 + 9 * i;
      job.samples = 256 + 128 * i;
      job.first_row = 40 * i;
      job.spread_angles(1 + i % 3, 10.0);
      job.steer();
      jobs.push_back(job);
    end
    run_jobs(jobs);
  endtask

  task automatic test_illegal_between();
    pwb_job jobs[$];
    pwb_job job;
    jobs.push_back(small_job());
    job = small_job();
    job.angles = 0;
    jobs.push_back(job);
    jobs.push_back(small_job());
    job = small_job();
    job.fnum16 = 65;
    jobs.push_back(job);
    jobs.push_back(small_job());
    run_jobs(jobs);
  endtask

  // One job at each entry rule's bound and one just beyond it
  typedef struct {
    string name;
    int code;
  } rule_case_t;

  function automatic pwb_job rule_job(string name, output int code);
    pwb_job job;
    longint unsigned top;
    job = small_job();
    job.rows = 4;
    job.columns = 2;
    job.samples = 128;
    code = 0;
    case (name)
      "angles_0": begin job.angles = 0; code = 1; end
      "angles_17": begin job.angles = 17; code = 1; end
      "angles_16": begin job.spread_angles(16, 10.0); job.steer(); job.samples = 64; end
      "samples_63": begin job.samples = 63; code = 2; end
      "samples_8193": begin job.samples = 8193; code = 2; end
      "samples_64": job.samples = 64;
      "align_ch_base": begin job.raw_word[2] = 32'h1; code = 3; end
      "align_line_stride": begin job.line_stride = 2 * job.samples + 1; code = 3; end
      "align_angle_stride": begin job.angle_stride = 128 * 256 + 1; code = 3; end
      "align_out_stride": begin job.out_stride = 2 * job.rows + 1; code = 3; end
      "pitch_15": begin job.pitch16 = 15; code = 4; end
      "pitch_65": begin job.pitch16 = 65; code = 4; end
      "pitch_q2_odd": begin job.q = 2; job.pitch16 = 33; code = 4; end
      "pitch_16": begin job.pitch16 = 16; job.x_first16 = 60 * 16; job.steer(); end
      "pitch_64": begin job.pitch16 = 64; job.x_first16 = 60 * 64; job.steer(); end
      "columns_0": begin job.columns = 0; code = 5; end
      "columns_257": begin job.columns = 257; job.q = 2; code = 5; end
      "columns_256": begin job.columns = 256; job.q = 2; job.x_first16 = 0; code = 5; end
      "columns_255": begin job.columns = 255; job.q = 2; job.x_first16 = 0; job.rows = 1; end
      "columns_edge": begin job.x_first16 = 127 * 32 - 32; job.columns = 2; end
      "columns_past_edge": begin job.x_first16 = 127 * 32 - 31; job.columns = 2; code = 5; end
      "rows_0": begin job.rows = 0; code = 6; end
      "rows_4097": begin job.rows = 4097; code = 6; end
      "rows_last_8191": begin job.first_row = 8190; job.rows = 2; job.samples = 8192; end
      "rows_last_8192": begin job.first_row = 8191; job.rows = 2; code = 6; end
      "fnum_7": begin job.fnum16 = 7; code = 7; end
      "fnum_65": begin job.fnum16 = 65; code = 7; end
      "fnum_8": job.fnum16 = 8;
      "fnum_64": job.fnum16 = 64;
      "amin_0": begin job.amin = 0; code = 7; end
      "amin_65": begin job.amin = 65; code = 7; end
      "amin_1": job.amin = 1;
      "amin_64": job.amin = 64;
      "out_stride_short": begin job.out_stride = 2 * job.rows - 2; code = 8; end
      "out_stride_exact": job.out_stride = 2 * job.rows;
      "out_stride_one_column": begin job.columns = 1; job.out_stride = 2; end
      "address_channels": begin job.raw_word[2] = 32'hFFFF_F000; job.raw_word[3] = 32'hFF; code = 9; end
      "address_output": code = 9;
      "row_a_negative": begin job.row_a[0] = -1; code = 10; end
      "row_a_above": begin job.row_a[0] = `ILL_PWB_ROW_A_MAX + 1; code = 10; end
      "row_a_max": job.row_a[0] = `ILL_PWB_ROW_A_MAX;
      "row_a_zero": job.row_a[0] = 0;
      "col_a_above": begin job.col_a[0] = (32 <<< 18) + 1; code = 11; end
      "col_a_below": begin job.col_a[0] = -(32 <<< 18) - 1; code = 11; end
      "col_a_max": job.col_a[0] = 32 <<< 18;
      "col_a_min": job.col_a[0] = -(32 <<< 18);
      "col_a_q2_above": begin job.q = 2; job.col_a[0] = (16 <<< 18) + 1; code = 11; end
      "col_a_q2_max": begin job.q = 2; job.col_a[0] = 16 <<< 18; end
      "row_fit": begin
        job.pitch16 = 64;
        job.columns = 64;
        job.x_first16 = 0;
        job.fnum16 = 8;
        job.amin = 64;
        job.first_row = 0;
        job.rows = 8;
        job.samples = 2048;
        job.row_a[0] = `ILL_PWB_ROW_A_MAX;
        job.col_a[0] = 64 <<< 18;
        job.origin[0] = 0;
        code = 12;
      end
      "first_rule_wins": begin job.angles = 0; job.samples = 1; job.pitch16 = 1; code = 1; end
      "last_rules_together": begin
        job.row_a[0] = -5;
        job.col_a[0] = 32'h7FFF_FFFF;
        code = 10;
      end
      default: fail($sformatf("unknown rule case %s", name));
    endcase
    return job;
  endfunction

  task automatic test_entry_rules();
    string names[$];
    pwb_job jobs[$];
    int intended[$];
    names = '{"angles_0", "angles_17", "angles_16", "samples_63", "samples_8193", "samples_64",
              "align_ch_base", "align_line_stride", "align_angle_stride", "align_out_stride",
              "pitch_15", "pitch_65", "pitch_q2_odd", "pitch_16", "pitch_64", "columns_0",
              "columns_257", "columns_256", "columns_255", "columns_edge", "columns_past_edge", "rows_0",
              "rows_4097", "rows_last_8191", "rows_last_8192", "fnum_7", "fnum_65", "fnum_8",
              "fnum_64", "amin_0", "amin_65", "amin_1", "amin_64", "out_stride_short",
              "out_stride_exact", "out_stride_one_column", "address_channels", "address_output",
              "row_a_negative", "row_a_above", "row_a_max", "row_a_zero", "col_a_above",
              "col_a_below", "col_a_max", "col_a_min", "col_a_q2_above", "col_a_q2_max",
              "row_fit", "first_rule_wins", "last_rules_together"};
    foreach (names[i]) begin
      int code;
      pwb_job job;
      job = rule_job(names[i], code);
      if (names[i] == "address_output") begin
        place(job);
        job.out_base = 40'hFF_FFFF_FFFF - job.output_bytes() + 3;
        job.write_descriptor();
      end else if (names[i] == "align_ch_base" || names[i] == "address_channels") begin
        place(job);
      end
      jobs.push_back(job);
      intended.push_back(code);
    end

    // The address rule at its bound: the output's last byte is 2^40 - 1
    begin
      pwb_job job;
      job = small_job();
      job.rows = 4;
      job.columns = 2;
      job.samples = 128;
      job.out_stride = 8;
      place(job);
      job.out_base = 40'hFF_FFFF_FFFF - job.output_bytes() + 1;
      pwb_tb_mem_fill_random(job.out_base - 64, job.output_bytes() + 64, 5);
      job.write_descriptor();
      names.push_back("address_at_bound");
      jobs.push_back(job);
      intended.push_back(0);
    end

    foreach (jobs[i]) begin
      if (jobs[i].desc_addr == 0) place(jobs[i]);
    end
    pwb_tb_mem_snapshot();
    foreach (jobs[i]) begin
      expect_job(jobs[i]);
      check(jobs[i].code == intended[i],
            $sformatf("rule case %s: the model gives code %0d, the specification %0d", names[i],
                      jobs[i].code, intended[i]));
    end
    for (int i = 0; i < jobs.size(); i++) begin
      $display("[%0d] rule case %s", cycle, names[i]);
      submit(jobs[i]);
      wait_records(1, job_budget(jobs[i]));
      pop_record(jobs[i]);
    end
    check_memory("after the entry rules");
    pwb_tb_job_clear();
  endtask

  // Full queue: the memory holds the first descriptor read back so nothing completes
  task automatic test_queue_full();
    pwb_job jobs[$];
    pwb_job extra;
    bit [31:0] value;
    for (int i = 0; i < 9; i++) begin
      pwb_job job;
      job = small_job();
      job.rows = 4;
      job.columns = 2;
      place(job);
      jobs.push_back(job);
    end
    pwb_tb_mem_snapshot();
    foreach (jobs[i]) expect_job(jobs[i]);
    u_mem.hold_until[0] = cycle + 4000;
    set_stage("eight jobs queued", 100000);
    for (int i = 0; i < 8; i++) submit(jobs[i], `ILL_PWB_SUBMIT_OK, 1'b1);
    reg_read(`ILL_PWB_REG_STATUS, value);
    check(value[7:4] == 8 && value[0], $sformatf("with eight jobs submitted: %s", status_text(value)));
    submit(jobs[8], `ILL_PWB_SUBMIT_FULL, 1'b1);
    reg_read(`ILL_PWB_REG_STATUS, value);
    check(value[7:4] == 8 && value[13:12] == `ILL_PWB_SUBMIT_FULL,
          $sformatf("after a refused ninth submit: %s", status_text(value)));
    reg_read(`ILL_PWB_REG_IRQ_STATUS, value);
    check(value[`ILL_PWB_IRQ_REFUSED], "the refused cause is not set after a full queue");
    reg_write(`ILL_PWB_REG_IRQ_STATUS, 32'hF);
    for (int i = 0; i < 8; i++) begin
      wait_records(1, 8 * job_budget(jobs[i]));
      pop_record(jobs[i]);
    end
    pwb_tb_job_abort(jobs[8].handle);
    check_memory("after a full queue");
    pwb_tb_job_clear();

    // The refused job runs when submitted again
    extra = jobs[8];
    jobs.delete();
    jobs.push_back(extra);
    extra.handle = -1;
    pwb_tb_mem_snapshot();
    expect_job(extra);
    submit(extra);
    wait_records(1, job_budget(extra));
    pop_record(extra);
    check_memory("after the refused job ran");
    pwb_tb_job_clear();
  endtask

  task automatic test_misaligned_submit();
    pwb_job job;
    bit [31:0] value;
    job = small_job();
    place(job);
    pwb_tb_mem_snapshot();
    for (int low = 2; low < 16; low += 2) begin
      pwb_job shifted;
      shifted = new_job();
      shifted.desc_addr = job.desc_addr + low;
      submit(shifted, `ILL_PWB_SUBMIT_ALIGN);
    end
    reg_read(`ILL_PWB_REG_STATUS, value);
    check(value[7:4] == 0 && !value[0], $sformatf("after misaligned submits: %s",
                                                  status_text(value)));
    wait_cycles(500);
    check(u_mem.read_bursts == 0, "a misaligned submit read memory");
    expect_job(job);
    submit(job);
    wait_records(1, job_budget(job));
    pop_record(job);
    check_memory("after misaligned submits");
    pwb_tb_job_clear();
  endtask

  // Abort the next job on its descriptor read
  task automatic abort_next_job(pwb_job job, bit check_idle = 1'b1);
    bit [31:0] value;
    u_mem.arm_read_error(0, RESP_SLVERR);
    submit(job);
    wait_records(1, 50000);
    reg_read(`ILL_PWB_REG_STATUS, value);
    check(value[1], $sformatf("queue not halted after an abort: %s", status_text(value)));
    pop_record(job, 1'b1);
    u_mem.clear_error();
  endtask

  task automatic test_halt_flush();
    pwb_job jobs[$];
    pwb_job aborted;
    bit [31:0] value;
    longint unsigned reads_before;
    for (int i = 0; i < 11; i++) begin
      pwb_job job;
      job = small_job();
      job.rows = 4;
      job.columns = 2;
      place(job);
      jobs.push_back(job);
    end
    pwb_tb_mem_snapshot();
    foreach (jobs[i]) expect_job(jobs[i]);

    set_stage("abort with two jobs queued behind", 200000);
    u_mem.arm_read_error(0, RESP_DECERR);
    u_mem.hold_until[1] = cycle + 300;
    submit(jobs[0], `ILL_PWB_SUBMIT_OK, 1'b1);
    submit(jobs[1], `ILL_PWB_SUBMIT_OK, 1'b1);
    submit(jobs[2], `ILL_PWB_SUBMIT_OK, 1'b1);
    wait_records(1, 50000);
    pop_record(jobs[0], 1'b1);
    u_mem.clear_error();
    reg_read(`ILL_PWB_REG_STATUS, value);
    check(value[1] && value[7:4] == 2 && !value[0],
          $sformatf("halted with two jobs queued: %s", status_text(value)));
    reg_read(`ILL_PWB_REG_IRQ_STATUS, value);
    check(value[`ILL_PWB_IRQ_ABORT] && value[`ILL_PWB_IRQ_DONE],
          $sformatf("IRQ_STATUS 0x%08x after an abort", value));
    reg_write(`ILL_PWB_REG_IRQ_STATUS, 32'hF);
    reads_before = u_mem.read_bursts;
    wait_cycles(2000);
    check(u_mem.read_bursts == reads_before, "a job started while the queue was halted");
    cover_point("halted_queue_holds");

    set_stage("submit while halted, then FLUSH", 200000);
    submit(jobs[3]);
    reg_read(`ILL_PWB_REG_STATUS, value);
    check(value[7:4] == 3, $sformatf("submit while halted: %s", status_text(value)));
    reg_write(`ILL_PWB_REG_CTRL, 32'h1 << `ILL_PWB_CTRL_FLUSH);
    reg_read(`ILL_PWB_REG_STATUS, value);
    check(value[1] && value[7:4] == 0,
          $sformatf("after FLUSH while halted: %s", status_text(value)));
    pwb_tb_job_abort(jobs[1].handle);
    pwb_tb_job_abort(jobs[2].handle);
    pwb_tb_job_abort(jobs[3].handle);

    set_stage("RESUME, then a job runs", 200000);
    reg_write(`ILL_PWB_REG_CTRL, 32'h1 << `ILL_PWB_CTRL_RESUME);
    reg_read(`ILL_PWB_REG_STATUS, value);
    check(!value[1], $sformatf("after RESUME: %s", status_text(value)));
    submit(jobs[4]);
    wait_records(1, job_budget(jobs[4]));
    pop_record(jobs[4]);
    reg_read(`ILL_PWB_REG_STATUS, value);
    check(value[11:8] == 0, $sformatf("discarded jobs left records: %s", status_text(value)));

    set_stage("RESUME and FLUSH together", 200000);
    u_mem.arm_read_error(0, RESP_SLVERR);
    submit(jobs[5], `ILL_PWB_SUBMIT_OK, 1'b1);
    submit(jobs[6], `ILL_PWB_SUBMIT_OK, 1'b1);
    wait_records(1, 50000);
    pop_record(jobs[5], 1'b1);
    u_mem.clear_error();
    reg_write(`ILL_PWB_REG_CTRL, (32'h1 << `ILL_PWB_CTRL_RESUME) | (32'h1 << `ILL_PWB_CTRL_FLUSH));
    reg_read(`ILL_PWB_REG_STATUS, value);
    check(!value[1] && value[7:4] == 0,
          $sformatf("after RESUME and FLUSH together: %s", status_text(value)));
    pwb_tb_job_abort(jobs[6].handle);
    wait_cycles(1000);
    reg_read(`ILL_PWB_REG_STATUS, value);
    check(value[11:8] == 0, "the flushed job ran after RESUME and FLUSH together");

    set_stage("FLUSH while running drops the waiting jobs", 200000);
    u_mem.hold_until[0] = cycle + 400;
    submit(jobs[7], `ILL_PWB_SUBMIT_OK, 1'b1);
    submit(jobs[8], `ILL_PWB_SUBMIT_OK, 1'b1);
    submit(jobs[9], `ILL_PWB_SUBMIT_OK, 1'b1);
    reg_write(`ILL_PWB_REG_CTRL, 32'h1 << `ILL_PWB_CTRL_FLUSH, 1'b1);
    reg_read(`ILL_PWB_REG_STATUS, value);
    check(value[7:4] == 1 && value[0], $sformatf("FLUSH with a running job: %s", status_text(value)));
    wait_records(1, job_budget(jobs[7]));
    pop_record(jobs[7]);
    pwb_tb_job_abort(jobs[8].handle);
    pwb_tb_job_abort(jobs[9].handle);
    wait_cycles(1000);
    reg_read(`ILL_PWB_REG_STATUS, value);
    check(value[11:8] == 0 && value[7:4] == 0,
          $sformatf("flushed jobs ran: %s", status_text(value)));

    set_stage("RESUME and FLUSH while not halted are harmless", 200000);
    reg_write(`ILL_PWB_REG_CTRL, 32'h1 << `ILL_PWB_CTRL_RESUME);
    reg_write(`ILL_PWB_REG_CTRL, 32'h1 << `ILL_PWB_CTRL_FLUSH);
    submit(jobs[10]);
    wait_records(1, job_budget(jobs[10]));
    pop_record(jobs[10]);

    check_memory("after halt, resume, flush and pop");
    pwb_tb_job_clear();
    same_cycle_sweeps();
  endtask

  // Sweep a control write across the cycle of a completion or an abort.
  // The block's event cycles cannot be seen at the ports, so a first run measures
  // when the interrupt follows the event, and the sweep lands the write over a
  // window around it; each outcome is checked against the order it implies.
  task automatic submit_now(pwb_job job);
    reg_write(`ILL_PWB_REG_SUBMIT_HI, {24'd0, job.desc_addr[39:32]}, 1'b1);
    reg_write(`ILL_PWB_REG_SUBMIT_LO, job.desc_addr[31:0], 1'b1);
  endtask

  task automatic tiny_job(output pwb_job job);
    job = small_job();
    job.rows = 2;
    job.columns = 1;
    place(job);
  endtask

  task automatic same_cycle_sweeps();
    bit [31:0] value;
    longint unsigned delay;
    longint unsigned start;
    pwb_job sweep;
    int halted_count;
    int running_count;

    set_stage("RESUME swept across an abort", 600000);
    reg_write(`ILL_PWB_REG_IRQ_STATUS, 32'hF);
    reg_write(`ILL_PWB_REG_IRQ_ENABLE, 32'h1 << `ILL_PWB_IRQ_ABORT);
    halted_count = 0;
    running_count = 0;
    delay = 0;
    for (int offset = -5; offset <= 5; offset++) begin
      tiny_job(sweep);
      pwb_tb_mem_snapshot();
      expect_job(sweep);
      u_mem.arm_read_error(0, RESP_SLVERR);
      submit_now(sweep);
      while (!u_mem.error_seen) @(posedge aclk);
      if (offset == -5) begin
        while (!irq) @(posedge aclk);
        delay = cycle - u_mem.error_cycle;
        $display("[%0d] the abort interrupt follows the error response by %0d cycles", cycle,
                 delay);
      end else begin
        while (longint'(cycle + 2) < longint'(u_mem.error_cycle + delay) + offset) @(posedge aclk);
        reg_write(`ILL_PWB_REG_CTRL, 32'h1 << `ILL_PWB_CTRL_RESUME, 1'b1);
      end
      wait_records(1, 50000);
      reg_read(`ILL_PWB_REG_STATUS, value, 1'b1);
      if (offset != -5) begin
        if (value[1]) halted_count++;
        else running_count++;
      end
      pop_record(sweep, 1'b1);
      u_mem.clear_error();
      reg_write(`ILL_PWB_REG_CTRL, 32'h1 << `ILL_PWB_CTRL_RESUME);
      reg_write(`ILL_PWB_REG_IRQ_STATUS, 32'hF);
      pwb_tb_job_clear();
    end
    $display("[%0d] RESUME swept across an abort: halted %0d times, running %0d times", cycle,
             halted_count, running_count);
    check(halted_count > 0, "a RESUME written before the abort interrupt never left the queue halted");
    if (halted_count > 0 && running_count > 0) cover_point("resume_at_abort_both_orders");

    set_stage("POP swept across a completion", 600000);
    reg_write(`ILL_PWB_REG_IRQ_ENABLE, 32'h1 << `ILL_PWB_IRQ_DONE);
    for (int offset = -5; offset <= 5; offset++) begin
      pwb_job first;
      pwb_job second;
      tiny_job(first);
      tiny_job(second);
      pwb_tb_mem_snapshot();
      expect_job(first);
      expect_job(second);
      submit_now(first);
      start = cycle;
      while (!irq) @(posedge aclk);
      if (offset == -5) begin
        delay = cycle - start;
        $display("[%0d] a tiny job's interrupt follows its submit by %0d cycles", cycle, delay);
      end
      reg_write(`ILL_PWB_REG_IRQ_STATUS, 32'hF, 1'b1);
      submit_now(second);
      start = cycle;
      while (longint'(cycle + 2) < longint'(start + delay) + offset) @(posedge aclk);
      reg_write(`ILL_PWB_REG_CTRL, 32'h1 << `ILL_PWB_CTRL_POP, 1'b1);
      done_count++;
      wait_records(1, 50000);
      reg_read(`ILL_PWB_REG_STATUS, value, 1'b1);
      check(value[11:8] == 1, $sformatf("POP near a completion: %s", status_text(value)));
      pop_record(second);
      reg_write(`ILL_PWB_REG_IRQ_STATUS, 32'hF);
      check_memory("after a POP near a completion");
      pwb_tb_job_clear();
    end
    cover_point("pop_near_completion");

    set_stage("FLUSH swept across a job start", 600000);
    for (int offset = -3; offset <= 3; offset++) begin
      pwb_job blocker;
      pwb_job waiting;
      bit [31:0] records;
      tiny_job(blocker);
      tiny_job(waiting);
      pwb_tb_mem_snapshot();
      expect_job(blocker);
      expect_job(waiting);
      submit_now(blocker);
      submit_now(waiting);
      while (!irq) @(posedge aclk);
      wait_cycles(offset + 3);
      reg_write(`ILL_PWB_REG_CTRL, 32'h1 << `ILL_PWB_CTRL_FLUSH, 1'b1);
      wait_idle(50000);
      reg_read(`ILL_PWB_REG_STATUS, records);
      pop_record(blocker);
      if (records[11:8] == 2) begin
        pop_record(waiting);
        cover_point("flush_kept_started_job");
      end else begin
        check(records[11:8] == 1 && records[7:4] == 0,
              $sformatf("after a FLUSH near a job start: %s", status_text(records)));
        pwb_tb_job_abort(waiting.handle);
        cover_point("flush_dropped_waiting_job");
      end
      reg_write(`ILL_PWB_REG_IRQ_STATUS, 32'hF);
      check_memory("after a FLUSH near a job start");
      pwb_tb_job_clear();
    end

    set_stage("submit and FLUSH back to back", 200000);
    tiny_job(sweep);
    pwb_tb_mem_snapshot();
    expect_job(sweep);
    submit_now(sweep);
    reg_write(`ILL_PWB_REG_CTRL, 32'h1 << `ILL_PWB_CTRL_FLUSH, 1'b1);
    wait_idle(50000);
    reg_read(`ILL_PWB_REG_STATUS, value);
    if (value[11:8] == 1) pop_record(sweep);
    else pwb_tb_job_abort(sweep.handle);
    check_memory("after a submit and a FLUSH back to back");
    pwb_tb_job_clear();
    reg_write(`ILL_PWB_REG_IRQ_ENABLE, 32'h0);
    reg_write(`ILL_PWB_REG_IRQ_STATUS, 32'hF);
  endtask

  // Point targets at known positions, bit-exact
  task automatic test_point_targets();
    pwb_job job;
    job = small_job();
    job.kind = DATA_POINTS;
    job.columns = 9;
    job.rows = 48;
    job.first_row = 180;
    job.x_first16 = 56 * 32;
    job.samples = 1024;
    job.spread_angles(3, 10.0);
    job.steer();
    job.line_stride = 2 * job.samples;
    job.angle_stride = 128 * job.line_stride;
    job.out_stride = 2 * job.rows;
    job.ch_base = allocate(job.channel_bytes());
    pwb_tb_chan_begin(job.data_seed, job.pitch16, job.samples, job.t0);
    for (int a = 0; a < job.angles; a++) pwb_tb_chan_angle(job.theta[a]);
    pwb_tb_chan_shape(4.0, 0.7, 100.0);
    pwb_tb_chan_target((job.x_first16 + 2 * job.pitch16) / 16.0, 100.0, 1.0);
    pwb_tb_chan_target((job.x_first16 + 6 * job.pitch16) / 16.0, 110.0, 0.5);
    pwb_tb_chan_target((job.x_first16 + 4 * job.pitch16) / 16.0, 95.5, -0.8);
    check(pwb_tb_chan_write(job.ch_base, job.line_stride, job.angle_stride) == 0,
          "channel data could not be generated");
    job.out_base = allocate(job.output_bytes() + 64) + 32;
    pwb_tb_mem_fill_random(job.out_base - 32, job.output_bytes() + 64, 3);
    job.desc_addr = allocate(`ILL_PWB_DESC_BYTES);
    job.write_descriptor();
    run_job(job);
  endtask

  // Random legal jobs, whole jobs randomized
  task automatic test_random_jobs();
    pwb_job jobs[$];
    pwb_random_job shape;
    shape = new();
    for (int i = 0; i < 5; i++) begin
      pwb_job job;
      check(shape.randomize() == 1, "a random job could not be drawn");
      job = new_job();
      job.angles = shape.angles;
      job.q = shape.q2 ? 2 : 1;
      job.shift = shape.shift;
      job.samples = shape.samples;
      job.t0 = shape.t0;
      job.pitch16 = shape.pitch16;
      job.x_first16 = shape.x_first16;
      job.columns = shape.columns;
      job.first_row = shape.first_row;
      job.rows = shape.rows;
      job.fnum16 = shape.fnum16;
      job.amin = shape.amin;
      job.kind = data_kind_t'($urandom_range(3, 0));
      job.snr_db = 10.0 + $urandom_range(40, 0);
      foreach (job.apod[j]) job.apod[j] = 8'($urandom);
      job.spread_angles(job.angles, real'(shape.span));
      job.steer();
      job.line_stride = 2 * job.samples + 16 * shape.line_pad;
      job.angle_stride = 128 * job.line_stride + 16 * shape.stride_pad;
      job.out_stride = 2 * job.rows + 2 * shape.line_pad;
      jobs.push_back(job);
    end
    u_mem.set_backpressure(70 + $urandom_range(30, 0));
    u_mem.set_latency(1, 20, 1, 20);
    run_jobs(jobs);
  endtask

  // Memory traffic shapes
  task automatic test_backpressure();
    pwb_job jobs[$];
    for (int i = 0; i < 3; i++) begin
      pwb_job job;
      job = small_job();
      job.columns = 3 + 2 * i;
      job.spread_angles(2, 6.0);
      job.steer();
      jobs.push_back(job);
    end
    u_mem.set_backpressure(40);
    u_mem.set_latency(1, 60, 1, 40);
    run_jobs(jobs);
    cover_point("backpressure");
  endtask

  task automatic test_long_stalls();
    pwb_job job;
    job = small_job();
    job.columns = 5;
    job.spread_angles(2, 6.0);
    job.steer();
    u_mem.stall_per_mille = 2;
    u_mem.stall_min = 200;
    u_mem.stall_max = 3000;
    u_mem.set_backpressure(80);
    watchdog_scale = 4;
    run_job(job);
    cover_point("long_stalls");
  endtask

  task automatic test_write_stall();
    pwb_job jobs[$];
    for (int i = 0; i < 2; i++) begin
      pwb_job job;
      job = small_job();
      job.columns = 5 + i;
      job.rows = 40;
      jobs.push_back(job);
    end
    u_mem.hold_until[3] = 30000;
    u_mem.hold_until[2] = 20000;
    watchdog_scale = 2;
    run_jobs(jobs);
    check(u_mem.w_stall_cycles > 1000, "the write channel was never held while data waited");
    cover_point("write_channel_stalled");
  endtask

  // Errors
  task automatic error_job(bit write_error, logic [1:0] resp);
    pwb_job job;
    pwb_job next;
    bit [31:0] value;
    bit [31:0] low;
    bit [31:0] high;
    int burst;
    job = small_job();
    job.columns = 6;
    job.rows = 48;
    job.spread_angles(2, 6.0);
    job.steer();
    next = small_job();
    place(job);
    place(next);
    pwb_tb_mem_snapshot();
    expect_job(job);
    expect_job(next);
    burst = write_error ? $urandom_range(3, 1) : $urandom_range(60, 10);
    if (write_error) u_mem.arm_write_error(burst, resp);
    else u_mem.arm_read_error(burst, resp);
    u_mem.set_backpressure(80);
    u_mem.set_latency(2, 30, 2, 30);
    submit(job);
    submit(next);
    wait_records(1, job_budget(job));
    check(u_mem.error_seen, "a record arrived before the error response was taken");
    check(u_mem.reads_outstanding == 0 && u_mem.writes_outstanding == 0,
          $sformatf("the abort record came with %0d reads and %0d writes outstanding",
                    u_mem.reads_outstanding, u_mem.writes_outstanding));
    pop_record(job, 1'b1);
    reg_read(`ILL_PWB_REG_ERR_ADDR_LO, low);
    reg_read(`ILL_PWB_REG_ERR_ADDR_HI, high);
    check({high[7:0], low} == u_mem.error_addr[39:0] && high[31:8] == 0,
          $sformatf("ERR_ADDR 0x%02x_%08x, expected 0x%010x", high, low, u_mem.error_addr));
    reg_read(`ILL_PWB_REG_STATUS, value);
    check(value[1] && value[7:4] == 1,
          $sformatf("after the abort, the queue should halt with one job: %s", status_text(value)));
    reg_read(`ILL_PWB_REG_IRQ_STATUS, value);
    check(value[`ILL_PWB_IRQ_ABORT], "the abort cause is not set");
    cover_point(write_error ? "write_error" : "read_error");

    u_mem.clear_error();
    reg_write(`ILL_PWB_REG_CTRL, 32'h1 << `ILL_PWB_CTRL_RESUME);
    wait_records(1, job_budget(next));
    pop_record(next);
    check_memory("after resume");
    pwb_tb_job_clear();
  endtask

  task automatic test_read_error();
    error_job(1'b0, RESP_SLVERR);
  endtask

  task automatic test_write_error();
    error_job(1'b1, RESP_DECERR);
  endtask

  // A read error and a write error taken in the same cycle: the read one is reported
  task automatic test_errors_same_cycle();
    pwb_job job;
    bit [31:0] value;
    bit [31:0] low;
    job = small_job();
    job.columns = 2;
    job.rows = 1200;
    job.first_row = 100;
    job.samples = 2048;
    job.fnum16 = 8;
    job.amin = 40;
    job.spread_angles(2, 20.0);
    job.steer();
    place(job);
    pwb_tb_mem_snapshot();
    expect_job(job);
    check(job.bands >= 2, $sformatf("the job has %0d bands, two or more are needed", job.bands));
    u_mem.set_latency(200, 200, 1, 1);
    u_mem.error_same_cycle = 1'b1;
    u_mem.arm_write_error(0, RESP_SLVERR);
    submit(job);

    // Arm the read error once output data flows, so that the next read belongs to a later band.
    // A read of the band being written would hold back the write data behind the held error.
    set_stage("waiting for the first write beat", job_budget(job));
    while (u_mem.write_beats == 0 && !u_mem.error_seen) @(posedge aclk);
    u_mem.arm_read_error(0, RESP_DECERR);
    wait_records(1, job_budget(job));
    if (!u_mem.error_both_same_cycle) begin
      $display("[%0d] the two error responses were not taken in one cycle (read at %0d)", cycle,
               u_mem.error_cycle);
    end
    check(u_mem.error_both_same_cycle, "the read and write errors did not meet in one cycle");
    pop_record(job, 1'b1);
    reg_read(`ILL_PWB_REG_ERR_ADDR_LO, low);
    check(low == u_mem.error_addr[31:0] && !u_mem.error_write,
          $sformatf("ERR_ADDR_LO 0x%08x, expected the read burst at 0x%010x", low,
                    u_mem.error_addr));
    check_memory("after two errors in one cycle");
    cover_point("errors_same_cycle");
    u_mem.clear_error();
    reg_write(`ILL_PWB_REG_CTRL, 32'h1 << `ILL_PWB_CTRL_RESUME);
    pwb_tb_job_clear();
  endtask

  // Reset in mid-traffic, an access in the first cycle after it, then a clean job
  task automatic test_reset_traffic();
    pwb_job job;
    bit [31:0] value;
    job = small_job();
    job.columns = 6;
    job.rows = 40;
    place(job);
    pwb_tb_mem_snapshot();
    expect_job(job);
    u_mem.set_backpressure(60);
    submit(job);
    set_stage("traffic before the reset", job_budget(job));
    while (u_mem.write_bursts < 2) @(posedge aclk);
    wait_cycles($urandom_range(5, 0));
    set_stage("reset in mid-traffic", 20000);
    @(posedge aclk);
    aresetn <= 1'b0;
    wait_cycles(5 + $urandom_range(10, 0));
    aresetn <= 1'b1;
    u_axil.read(`ILL_PWB_REG_ID, value, 1'b1);
    check(value == `ILL_PWB_ID_VALUE,
          $sformatf("ID read in the first cycle after reset: 0x%08x", value));
    cover_point("access_first_cycle_after_reset");
    reg_read(`ILL_PWB_REG_STATUS, value);
    check(value == 0, $sformatf("after reset: %s", status_text(value)));
    reg_read(`ILL_PWB_REG_DONE_COUNT, value);
    check(value == 0, $sformatf("DONE_COUNT %0d after reset", value));
    reg_read(`ILL_PWB_REG_COMP_STATUS, value);
    check(value == 0, $sformatf("COMP_STATUS 0x%08x after reset", value));
    reg_read(`ILL_PWB_REG_IRQ_STATUS, value);
    check(value == 0, $sformatf("IRQ_STATUS 0x%08x after reset", value));
    done_count = 0;
    pwb_tb_job_clear();
    u_mem.set_backpressure(100);

    // A write in the first cycle after a second reset
    @(posedge aclk);
    aresetn <= 1'b0;
    wait_cycles(3);
    aresetn <= 1'b1;
    u_axil.write(`ILL_PWB_REG_IRQ_ENABLE, 32'h9, 4'hF, 1'b1);
    reg_read(`ILL_PWB_REG_IRQ_ENABLE, value);
    check(value == 32'h9, $sformatf("IRQ_ENABLE 0x%08x after a write in the first cycle", value));
    reg_write(`ILL_PWB_REG_IRQ_ENABLE, 32'h0);
    run_job(small_job());
  endtask

  task automatic test_random_start();
    bit [31:0] value;
    reg_read(`ILL_PWB_REG_STATUS, value);
    check(value == 0, $sformatf("after reset from a random state: %s", status_text(value)));
    reg_read(`ILL_PWB_REG_IRQ_STATUS, value);
    check(value == 0, $sformatf("IRQ_STATUS 0x%08x after reset from a random state", value));
    reg_read(`ILL_PWB_REG_COMP_STATUS, value);
    check(value == 0, $sformatf("COMP_STATUS 0x%08x after reset from a random state", value));
    reg_read(`ILL_PWB_REG_DONE_COUNT, value);
    check(value == 0, $sformatf("DONE_COUNT 0x%08x after reset from a random state", value));
    check(u_mem.read_bursts == 0 && u_mem.write_bursts == 0, "memory traffic with no job");
    run_job(small_job());
  endtask

  // Saturation: full-scale data, every weight 255 and no output shift
  task automatic test_saturation();
    pwb_job job;
    job = small_job();
    job.kind = DATA_FULL_SCALE;
    foreach (job.apod[j]) job.apod[j] = 8'd255;
    job.shift = 0;
    job.fnum16 = 8;
    job.amin = 64;
    job.columns = 4;
    job.rows = 24;
    run_job(job);
    check(job.saturated > 0, "the model saturates no pixel, the job is not strong enough");
  endtask

  // Review cases
  task automatic test_fill_past_end();
    pwb_job jobs[$];
    for (int i = 0; i < 2; i++) begin
      pwb_job job;
      job = small_job();
      job.samples = 300 + 10 * i;
      job.first_row = 200;
      job.rows = 40;
      job.line_stride = 2 * job.samples;
      job.angle_stride = 128 * job.line_stride;
      job.spread_angles(2, 12.0);
      job.steer();
      jobs.push_back(job);
    end
    run_jobs(jobs);
  endtask

  task automatic test_q2_wide();
    pwb_job job;
    job = small_job();
    job.q = 2;
    job.pitch16 = 16;
    job.columns = 255;
    job.x_first16 = 0;
    job.rows = 3;
    job.first_row = 300;
    job.samples = 1024;
    job.spread_angles(2, 10.0);
    job.steer();
    run_job(job);
  endtask

  task automatic test_accumulator_words();
    pwb_job job;
    job = small_job();
    job.q = 2;
    job.pitch16 = 32;
    job.columns = 200;
    job.x_first16 = 0;
    job.fnum16 = 64;
    job.amin = 1;
    job.first_row = 100;
    job.rows = 330;
    job.samples = 1024;
    job.spread_angles(1, 0.0);
    job.steer();
    run_job(job);
    check(job.first_rows == 324, $sformatf("the first band has %0d rows, 324 meant", job.first_rows));
  endtask

  task automatic test_reference_write_stall();
    pwb_job job;
    job = new_job();
    job.samples = 2048;
    job.columns = 127;
    job.rows = 1600;
    job.first_row = 0;
    job.pitch16 = 32;
    job.x_first16 = 0;
    job.fnum16 = 24;
    job.amin = 4;
    job.shift = 2;
    job.hann_apod();
    job.spread_angles(5, 8.0);
    job.steer();
    u_mem.hold_until[3] = 200000;
    watchdog_scale = 2;
    run_job(job);
    cover_point("reference_write_stall");
  endtask

  task automatic test_steering_bounds();
    pwb_job jobs[$];
    int codes[$];
    int values[$];
    values = '{`ILL_PWB_ROW_A_MAX + 1, -1, 32'h8000_0000};
    foreach (values[i]) begin
      pwb_job job;
      job = small_job();
      job.rows = 4;
      job.spread_angles(3, 5.0);
      job.steer();
      job.row_a[i % 3] = values[i];
      jobs.push_back(job);
      codes.push_back(10);
    end
    for (int q = 1; q <= 2; q++) begin
      for (int sign = -1; sign <= 1; sign += 2) begin
        pwb_job job;
        job = small_job();
        job.rows = 4;
        job.q = q;
        job.spread_angles(2, 5.0);
        job.steer();
        job.col_a[1] = sign * (((job.pitch16 <<< 18) / q) + 1);
        jobs.push_back(job);
        codes.push_back(11);
      end
    end
    begin
      pwb_job job;
      job = small_job();
      job.rows = 4;
      job.row_a[0] = `ILL_PWB_ROW_A_MAX;
      job.col_a[0] = -(job.pitch16 <<< 18);
      jobs.push_back(job);
      codes.push_back(0);
    end
    run_jobs(jobs);
    foreach (jobs[i]) begin
      check(jobs[i].code == codes[i], $sformatf("steering case %0d: the model gives code %0d, the specification %0d",
                                                i, jobs[i].code, codes[i]));
    end
  endtask

  // Channel buffer fit that counts recorded samples only: the B8 job and one sample past each edge
  function automatic pwb_job clipped_fit_job(int samples, int t0);
    pwb_job job;
    job = small_job();
    job.samples = samples;
    job.t0 = t0;
    job.pitch16 = 64;
    job.x_first16 = 0;
    job.columns = 128;
    job.first_row = 0;
    job.rows = 16;
    job.fnum16 = 8;
    job.amin = 64;
    job.shift = 4;
    job.theta[0] = 45.0;
    job.steer();
    return job;
  endfunction

  task automatic test_row_fit_clipped();
    pwb_job refused[$];
    pwb_job legal[$];
    string refused_names[$];
    string legal_names[$];
    bit [31:0] fill;

    // Ns 513 leaves khi 616 at sample 512; t0 7012 puts khi at 512 above klo -112
    refused.push_back(clipped_fit_job(513, 0));
    refused_names.push_back("B8 with Ns 513");
    refused.push_back(clipped_fit_job(2048, 7012));
    refused_names.push_back("klo -112 with khi 512");
    foreach (refused[i]) place(refused[i]);
    pwb_tb_mem_snapshot();
    foreach (refused[i]) begin
      expect_job(refused[i]);
      check(refused[i].code == int'(`ILL_PWB_CODE_ROW_FIT),
            $sformatf("%s: the model gives code %0d, the specification ROW_FIT", refused_names[i],
                      refused[i].code));
    end

    // Refused jobs read only their descriptors and write nothing
    foreach (refused[i]) begin
      longint unsigned reads;
      longint unsigned writes;
      set_stage($sformatf("%s, one sample past the half", refused_names[i]),
                job_budget(refused[i]));
      reads = u_mem.read_bursts;
      writes = u_mem.write_bursts;
      submit(refused[i]);
      wait_records(1, job_budget(refused[i]));
      pop_record(refused[i]);
      reg_read(`ILL_PWB_REG_FILL_CYCLES, fill);
      $display("[%0d] %s: %0d read bursts, %0d write bursts, FILL_CYCLES %0d", cycle,
               refused_names[i], u_mem.read_bursts - reads, u_mem.write_bursts - writes, fill);
      check(u_mem.write_bursts == writes,
            $sformatf("%s: the refused job wrote %0d bursts", refused_names[i],
                      u_mem.write_bursts - writes));
      check(fill == 0, $sformatf("%s: FILL_CYCLES %0d after a refused job", refused_names[i], fill));
    end
    check_done_count();
    check_memory("after the refused jobs");
    pwb_tb_job_clear();

    // Ns 512 cuts khi 616 to 511 above klo 0; t0 7013 puts khi at 511 above klo -112
    legal.push_back(clipped_fit_job(512, 0));
    legal_names.push_back("B8");
    legal.push_back(clipped_fit_job(2048, 7013));
    legal_names.push_back("klo -112 with khi 511");
    foreach (legal[i]) begin
      set_stage($sformatf("%s, exactly one half of recorded samples", legal_names[i]), 0);
      run_job(legal[i]);
      check(legal[i].code == 0 && legal[i].bands == 1 && legal[i].first_rows == legal[i].rows,
            $sformatf("%s: the model gives code %0d and %0d bands, the specification one band of %0d rows",
                      legal_names[i], legal[i].code, legal[i].bands, legal[i].rows));
    end
  endtask

  // A tiny job with a fixed layout, so that every copy takes the same cycles
  task automatic fixed_tiny_job(output pwb_job job);
    job = small_job();
    job.rows = 2;
    job.columns = 1;
    job.line_stride = 2 * job.samples;
    job.angle_stride = 128 * job.line_stride;
    job.out_stride = 2 * job.rows;
    place(job, 0);
    job.out_base = job.out_base & ~longint'(15);
    job.write_descriptor();
  endtask

  // FLUSH swept across the cycle in which the waiting job starts. The start is
  // not seen at the ports, so the sweep is timed from the submit of the job
  // ahead, whose length a first run measures. A FLUSH before the start drops the
  // waiting job, and one in the start cycle or later keeps it.
  task automatic test_flush_at_start();
    pwb_job blocker;
    bit [31:0] records;
    longint unsigned delay;
    longint unsigned start;
    int kept;
    int dropped;

    set_stage("time a job from its submit to its interrupt", 200000);
    reg_write(`ILL_PWB_REG_IRQ_ENABLE, 32'h1 << `ILL_PWB_IRQ_DONE);
    fixed_tiny_job(blocker);
    pwb_tb_mem_snapshot();
    expect_job(blocker);
    submit_now(blocker);
    start = cycle;
    while (!irq) @(posedge aclk);
    delay = cycle - start;
    $display("[%0d] a tiny job's interrupt follows its submit by %0d cycles", cycle, delay);
    pop_record(blocker);
    reg_write(`ILL_PWB_REG_IRQ_STATUS, 32'hF);
    check_memory("after the timed job");
    pwb_tb_job_clear();

    set_stage("FLUSH swept across a job start", 800000);
    kept = 0;
    dropped = 0;
    for (int offset = -6; offset <= 5; offset++) begin
      pwb_job waiting;
      fixed_tiny_job(blocker);
      fixed_tiny_job(waiting);
      pwb_tb_mem_snapshot();
      expect_job(blocker);
      expect_job(waiting);
      submit_now(blocker);
      start = cycle;
      submit_now(waiting);
      while (longint'(cycle + 2) < longint'(start + delay) + offset) @(posedge aclk);
      reg_write(`ILL_PWB_REG_CTRL, 32'h1 << `ILL_PWB_CTRL_FLUSH, 1'b1);
      wait_idle(50000);
      reg_read(`ILL_PWB_REG_STATUS, records);
      pop_record(blocker);
      if (records[11:8] == 2) begin
        pop_record(waiting);
        kept++;
      end else begin
        check(records[11:8] == 1 && records[7:4] == 0,
              $sformatf("FLUSH at offset %0d: %s", offset, status_text(records)));
        check(kept == 0, $sformatf("FLUSH at offset %0d dropped the waiting job after an earlier FLUSH kept it",
                                   offset));
        pwb_tb_job_abort(waiting.handle);
        dropped++;
      end
      $display("[%0d] FLUSH at offset %0d %s the waiting job", cycle, offset,
               (records[11:8] == 2) ? "kept" : "dropped");
      reg_write(`ILL_PWB_REG_IRQ_STATUS, 32'hF);
      check_memory($sformatf("after a FLUSH at offset %0d", offset));
      pwb_tb_job_clear();
    end
    $display("[%0d] FLUSH swept across a job start: dropped %0d times, kept %0d times", cycle, dropped, kept);
    check(kept > 0 && dropped > 0, "the FLUSH sweep did not land on both sides of the job start");
    if (kept > 0 && dropped > 0) cover_point("flush_both_sides_of_start");
    reg_write(`ILL_PWB_REG_IRQ_ENABLE, 32'h0);
  endtask

  // The tap array moves to the next band's half while the band before still
  // writes its output through a write data channel that is ready one cycle in ten
  task automatic test_write_stall_half_swap();
    pwb_job job;
    job = small_job();
    job.columns = 16;
    job.rows = 1200;
    job.first_row = 100;
    job.samples = 2048;
    job.fnum16 = 8;
    job.amin = 40;
    job.spread_angles(2, 20.0);
    job.steer();
    u_mem.w_ready_percent = 10;
    watchdog_scale = 2;
    run_job(job);
    check(job.bands >= 2, $sformatf("the job has %0d bands, two or more are needed", job.bands));
    check(u_mem.w_stall_cycles > 1000, "the write data channel was never held while data waited");
    cover_point("write_stall_band_change");
  endtask

  // Reference job: the throughput targets under a fixed memory
  task automatic test_reference_job();
    pwb_job job;
    longint unsigned region;
    bit [31:0] cycles;
    bit [31:0] busy;
    bit [31:0] fill;
    bit [31:0] start;
    bit [31:0] stall;
    bit [31:0] bands;
    longint unsigned busy_tenths;
    string plan;
    job = new_job();
    job.samples = 2048;
    job.columns = 128;
    job.rows = 2048;
    job.first_row = 0;
    job.pitch16 = 32;
    job.q = 1;
    job.x_first16 = 0;
    job.fnum16 = 24;
    job.amin = 2;
    job.t0 = 0;
    job.shift = 5;
    job.hann_apod();
    job.spread_angles(5, 8.0);
    job.steer();

    // Lines, angles and output on 4 KB boundaries
    set_stage("place the reference job", 0);
    job.line_stride = 2 * job.samples;
    job.angle_stride = 128 * job.line_stride;
    job.out_stride = 2 * job.rows;
    job.ch_base = allocate(job.channel_bytes());
    fill_channels(job);
    region = allocate(job.output_bytes() + 2 * 4096);
    pwb_tb_mem_fill_random(region, job.output_bytes() + 2 * 4096, job.data_seed);
    job.out_base = region + 4096;
    job.desc_addr = allocate(`ILL_PWB_DESC_BYTES);
    job.write_descriptor();
    pwb_tb_mem_snapshot();
    expect_job(job);
    check(job.code == 0, $sformatf("the reference job is illegal, code %0d", job.code));
    check(job.saturated == 0,
          $sformatf("the model saturates %0d pixels at output shift %0d", job.saturated, job.shift));
    plan = "";
    for (int b = 0; b < job.bands; b++) begin
      plan = {plan, $sformatf(" %0d", pwb_tb_job_band_rows(job.handle, b))};
    end

    // Fixed memory
    u_mem.set_backpressure(100);
    u_mem.set_latency(40, 40, 20, 20);
    $display("[%0d] memory: reads after 40 cycles, write responses 20 cycles after the last beat",
             cycle);

    // Run and read the counters
    submit(job);
    wait_records(1, job_budget(job));
    reg_read(`ILL_PWB_REG_COMP_CYCLES, cycles);
    reg_read(`ILL_PWB_REG_COMP_BUSY, busy);
    reg_read(`ILL_PWB_REG_FILL_CYCLES, fill);
    reg_read(`ILL_PWB_REG_START_CYCLES, start);
    reg_read(`ILL_PWB_REG_STALL_CYCLES, stall);
    reg_read(`ILL_PWB_REG_BANDS, bands);
    pop_record(job);
    check_bands(job);
    check_done_count();
    check_memory("after the reference job");

    // Figures
    $display("%s: COMP_CYCLES %0d, COMP_BUSY %0d, FILL_CYCLES %0d, START_CYCLES %0d, STALL_CYCLES %0d",
             test_name, cycles, busy, fill, start, stall);
    $display("%s: plan of the block: %0d bands, first band %0d rows (BANDS 0x%08x)", test_name,
             bands[28:16], bands[12:0], bands);
    $display("%s: plan of the model: %0d bands, first band %0d rows, rows of each band:%s",
             test_name, job.bands, job.first_rows, plan);
    if (job.bands > 0) begin
      $display("%s: %0d cycles per band and angle (%0d bands, %0d angles), %0d rows taken in each",
               test_name, cycles / (job.bands * job.angles), job.bands, job.angles,
               busy / (job.bands * job.angles));
    end
    busy_tenths = (cycles == 0) ? 0 : (1000 * longint'(busy) + cycles / 2) / cycles;
    $display("target: pwb_job_cycles pwb %0d <= 800000 %s", cycles,
             (cycles <= 800000) ? "PASS" : "MISS");
    $display("target: pwb_busy_percent pwb %0d.%0d >= 85 %s", busy_tenths / 10, busy_tenths % 10,
             (busy_tenths >= 850) ? "PASS" : "MISS");
    pwb_tb_job_clear();
    set_stage("counters read", 0);
  endtask

  // Dispatch
  task automatic run_test();
    case (test_name)
      "model_point": test_model_point();
      "smoke": test_smoke();
      "register_map": test_register_map();
      "one_angle": test_one_angle();
      "sixteen_angles": test_sixteen_angles();
      "one_column": test_one_column();
      "odd_columns": test_odd_columns();
      "q2": test_q2();
      "pitch_steering": test_pitch_steering();
      "one_row_bands": test_one_row_bands();
      "largest_bands": test_largest_bands();
      "samples_64": test_samples_64();
      "samples_8192": test_samples_8192();
      "band_edges": test_band_edges();
      "back_to_back": test_back_to_back();
      "illegal_between": test_illegal_between();
      "entry_rules": test_entry_rules();
      "queue_full": test_queue_full();
      "misaligned_submit": test_misaligned_submit();
      "halt_flush": test_halt_flush();
      "point_targets": test_point_targets();
      "random_jobs": test_random_jobs();
      "backpressure": test_backpressure();
      "long_stalls": test_long_stalls();
      "write_stall": test_write_stall();
      "read_error": test_read_error();
      "write_error": test_write_error();
      "errors_same_cycle": test_errors_same_cycle();
      "reset_traffic": test_reset_traffic();
      "random_start": test_random_start();
      "saturation": test_saturation();
      "fill_past_end": test_fill_past_end();
      "q2_wide": test_q2_wide();
      "accumulator_words": test_accumulator_words();
      "reference_write_stall": test_reference_write_stall();
      "steering_bounds": test_steering_bounds();
      "reference_job": test_reference_job();
      "row_fit_clipped": test_row_fit_clipped();
      "flush_at_start": test_flush_at_start();
      "write_stall_half_swap": test_write_stall_half_swap();
      default: fail($sformatf("unknown test '%s'", test_name));
    endcase
  endtask

  // Main
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WATCHDOG_SCALE=%d", watchdog_scale)) watchdog_scale = 1;
    process::self().srandom(seed);
    $display("%s: seed %0d", test_name, seed);
    pwb_tb_mem_clear();
    pwb_tb_job_clear();

    set_stage("reset", 2000);
    aresetn = 1'b0;
    wait_cycles(8);
    aresetn <= 1'b1;
    @(posedge aclk);
    set_stage("run", 0);

    run_test();

    set_stage("drain", 20000);
    wait_cycles(100);
    check(u_mem.idle(), "memory traffic still outstanding at the end");
    report_and_finish();
  end
