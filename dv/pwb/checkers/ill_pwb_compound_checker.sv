// Beamformer compounder checker

`include "ill_pwb_defs.vh"

module ill_pwb_compound_checker (
    input logic aclk,
    input logic aresetn,
    input logic [`ILL_PWB_CFG_W-1:0] cfg,
    input logic job_flush,
    input logic s_cpass_valid,
    input logic s_cpass_ready,
    input logic [`ILL_PWB_PD_W-1:0] s_cpass_data,
    input logic s_sum_valid,
    input logic s_sum_ready,
    input logic [`ILL_PWB_LANE_SUM_W-1:0] s_sum0,
    input logic [`ILL_PWB_LANE_SUM_W-1:0] s_sum1,
    input logic s_sum_last,
    input logic [`ILL_PWB_LANES-1:0] m_pix_valid,
    input logic [`ILL_PWB_LANES-1:0] m_pix_ready,
    input logic [`ILL_PWB_LANES*`ILL_PWB_OUT_W-1:0] m_pix_data,
    input logic [`ILL_PWB_SATURATED_W-1:0] saturated,

    // Accumulator port and word queue
    input logic [`ILL_PWB_LANES-1:0] acc_ce,
    input logic acc_we,
    input logic [`ILL_PWB_ACC_ADDR_W-1:0] acc_addr,
    input logic [`ILL_PWB_LANES*`ILL_PWB_ACC_WORD_W-1:0] acc_wdata,
    input logic [`ILL_PWB_LANES*`ILL_PWB_ACC_WORD_W-1:0] acc_rdata,
    input logic entry_push_valid,
    input logic entry_push_ready
);

  localparam int LANES = `ILL_PWB_LANES;
  localparam int ACC_W = `ILL_PWB_ACC_W;
  localparam int OUT_W = `ILL_PWB_OUT_W;
  localparam int SUM_W = `ILL_PWB_LANE_SUM_W;
  localparam int WORD_ROWS = `ILL_PWB_ACC_ROWS;
  localparam int WORD_W = `ILL_PWB_ACC_WORD_W;
  localparam int DEPTH = `ILL_PWB_ACC_DEPTH;
  localparam int NEVER = -1;

  // Cycles without pixels before the saturation count is compared
  localparam int SETTLE_CYCLES = 4;

  logic cpass_take;
  logic sum_take;
  logic [LANES-1:0] pix_take;
  logic acc_read;
  logic acc_write;

  assign cpass_take = s_cpass_valid && s_cpass_ready;
  assign sum_take   = s_sum_valid && s_sum_ready;
  assign pix_take   = m_pix_valid & m_pix_ready;
  assign acc_read   = acc_ce[0] && !acc_we;
  assign acc_write  = acc_ce[0] && acc_we;

  // Transfers
  logic [2*SUM_W:0] sum_row;
  logic [OUT_W-1:0] pixel0;
  logic [OUT_W-1:0] pixel1;

  assign sum_row = {s_sum_last, s_sum1, s_sum0};
  assign pixel0 = m_pix_data[OUT_W-1:0];
  assign pixel1 = m_pix_data[2*OUT_W-1:OUT_W];

  // Reference arithmetic
  function automatic int angle_share(logic [SUM_W-1:0] sum, int round);
    longint biased;
    biased = longint'($signed(sum)) + (longint'(1) << (`ILL_PWB_ANGLE_SHIFT_BASE - 1 + round));
    return int'(biased >>> (`ILL_PWB_ANGLE_SHIFT_BASE + round));
  endfunction

  function automatic int wrap_acc(int value);
    logic [ACC_W-1:0] bits;
    bits = value[ACC_W-1:0];
    return int'($signed(bits));
  endfunction

  function automatic int scale_pixel(int acc, int shift, output bit clamped);
    longint scaled;
    scaled  = longint'(acc) + ((shift > 0) ? (longint'(1) << (shift - 1)) : 0);
    scaled  = scaled >>> shift;
    clamped = (scaled > 32767) || (scaled < -32768);
    if (scaled > 32767) begin
      return 32767;
    end else if (scaled < -32768) begin
      return -32768;
    end
    return int'(scaled);
  endfunction

  // Passes by the rows they expect
  int pass_index_q[$];
  int pass_rows_q[$];
  int pass_sweep_q[$];
  bit pass_lane1_q[$];
  bit pass_first_q[$];
  bit pass_last_q[$];

  // Accumulator accesses expected in order
  int read_addr_q[$];
  int read_sweep_q[$];
  bit read_lane1_q[$];
  int write_addr_q[$];
  int write_sweep_q[$];
  bit write_lane1_q[$];
  logic [LANES*WORD_W-1:0] write_word_q[$];
  logic [WORD_ROWS-1:0] write_slots_q[$];

  // Rows taken and pixels owed
  logic [SUM_W-1:0] sum0_q[$];
  logic [SUM_W-1:0] sum1_q[$];
  bit sum_last_q[$];
  logic [OUT_W-1:0] pixel_q[LANES][$];

  // Shadows of the banks: reference sums, the sweep that last wrote and
  // read each word since the last flush, and the word written
  int reference[LANES][DEPTH*WORD_ROWS];
  int written_by[LANES][DEPTH];
  int read_by[LANES][DEPTH];
  logic [WORD_W-1:0] stored[LANES][DEPTH];

  int sweep_reg;
  int expected_pass_reg;
  int row_reg;
  bit job_open_reg;
  int saturated_expected_reg;
  int quiet_cycles_reg;
  bit read_pending_reg;
  int read_pending_addr_reg;
  bit read_pending_lane1_reg;

  // Apply the rows whose passes are known
  task automatic take_rows();
    int round;
    int shift;
    int words;
    int addr;
    int slot;
    int value;
    int acc;
    int pixel;
    bit clamped;
    logic [LANES*WORD_W-1:0] word;
    logic [SUM_W-1:0] sum;

    round = int'(cfg[`ILL_PWB_CFG_ROUND]);
    shift = int'(cfg[`ILL_PWB_CFG_SHIFT]);
    while ((sum0_q.size() != 0) && (pass_rows_q.size() != 0)) begin
      words = (pass_rows_q[0] + WORD_ROWS - 1) / WORD_ROWS;
      addr  = pass_index_q[0] * words + row_reg / WORD_ROWS;
      slot  = row_reg % WORD_ROWS;
      row_last :
      assert (sum_last_q[0] == (row_reg == pass_rows_q[0] - 1))
      else
        $error(
            "%m: row %0d of %0d of pass %0d has last flag %0b",
            row_reg,
            pass_rows_q[0],
            pass_index_q[0],
            sum_last_q[0]
        );
      for (int lane = 0; lane < LANES; lane++) begin
        if ((lane == 0) || pass_lane1_q[0]) begin
          sum = (lane == 0) ? sum0_q[0] : sum1_q[0];
          value = angle_share(sum, round);
          acc = pass_first_q[0] ? value : wrap_acc(reference[lane][addr*WORD_ROWS+slot] + value);
          reference[lane][addr*WORD_ROWS+slot] = acc;
          if (pass_last_q[0]) begin
            pixel = scale_pixel(acc, shift, clamped);
            pixel_q[lane].push_back(pixel[OUT_W-1:0]);
            saturated_expected_reg += int'(clamped);
          end
        end
      end

      // Owe the word's write once its last row is in
      if (!pass_last_q[0] && ((slot == WORD_ROWS - 1) || (row_reg == pass_rows_q[0] - 1))) begin
        word = '0;
        for (int lane = 0; lane < LANES; lane++) begin
          for (int index = 0; index <= slot; index++) begin
            word[lane*WORD_W+index*ACC_W+:ACC_W] = reference[lane][addr*WORD_ROWS+index][ACC_W-1:0];
          end
        end
        write_word_q.push_back(word);
        write_slots_q.push_back(WORD_ROWS'((1 << (slot + 1)) - 1));
      end

      void'(sum0_q.pop_front());
      void'(sum1_q.pop_front());
      void'(sum_last_q.pop_front());
      if (row_reg == pass_rows_q[0] - 1) begin
        row_reg = 0;
        void'(pass_index_q.pop_front());
        void'(pass_rows_q.pop_front());
        void'(pass_sweep_q.pop_front());
        void'(pass_lane1_q.pop_front());
        void'(pass_first_q.pop_front());
        void'(pass_last_q.pop_front());
      end else begin
        row_reg = row_reg + 1;
      end
    end
  endtask

  // Expect the words of a pass
  task automatic take_pass();
    int index;
    int rows;
    int words;
    bit lane1;
    bit first;
    bit last;

    index = int'(s_cpass_data[`ILL_PWB_PD_PASS]);
    rows  = int'(s_cpass_data[`ILL_PWB_PD_ROWS]);
    words = (rows + WORD_ROWS - 1) / WORD_ROWS;
    lane1 = s_cpass_data[`ILL_PWB_PD_LANE1];
    first = s_cpass_data[`ILL_PWB_PD_FIRST_ANGLE];
    last  = s_cpass_data[`ILL_PWB_PD_LAST_ANGLE];
    pass_order :
    assert ((index == expected_pass_reg) && (rows > 0) && ((index + 1) * words <= DEPTH))
    else $error("%m: pass %0d of %0d rows, expected pass %0d", index, rows, expected_pass_reg);
    pass_index_q.push_back(index);
    pass_rows_q.push_back(rows);
    pass_sweep_q.push_back(sweep_reg);
    pass_lane1_q.push_back(lane1);
    pass_first_q.push_back(first);
    pass_last_q.push_back(last);
    for (int word = 0; word < words; word++) begin
      if (!first) begin
        read_addr_q.push_back(index * words + word);
        read_sweep_q.push_back(sweep_reg);
        read_lane1_q.push_back(lane1);
      end
      if (!last) begin
        write_addr_q.push_back(index * words + word);
        write_sweep_q.push_back(sweep_reg);
        write_lane1_q.push_back(lane1);
      end
    end
    if (s_cpass_data[`ILL_PWB_PD_HALF_LAST]) begin
      sweep_reg = sweep_reg + 1;
      expected_pass_reg = 0;
    end else begin
      expected_pass_reg = index + 1;
    end
  endtask

  // Check a read against the angle before
  task automatic check_read();
    int addr;
    int sweep;
    bit lane1;

    addr = int'(acc_addr);
    read_expected :
    assert (read_addr_q.size() != 0)
    else $error("%m: accumulator read of word %0d that no pass owes", addr);
    if (read_addr_q.size() != 0) begin
      sweep = read_sweep_q.pop_front();
      lane1 = read_lane1_q.pop_front();
      read_in_order :
      assert ((addr == read_addr_q[0]) && (acc_ce[1] == lane1))
      else
        $error(
            "%m: read of word %0d lanes %b, expected word %0d lanes %b",
            addr,
            acc_ce,
            read_addr_q[0],
            {
              lane1, 1'b1
            }
        );
      void'(read_addr_q.pop_front());
      for (int lane = 0; lane < LANES; lane++) begin
        if (acc_ce[lane]) begin
          read_after_previous_angle :
          assert (written_by[lane][addr] == sweep - 1)
          else
            $error(
                "%m: lane %0d word %0d read by sweep %0d holds the write of sweep %0d",
                lane,
                addr,
                sweep,
                written_by[lane][addr]
            );
          read_once :
          assert (read_by[lane][addr] != sweep)
          else $error("%m: lane %0d word %0d read twice by sweep %0d", lane, addr, sweep);
          read_by[lane][addr] = sweep;
        end
      end
    end
  endtask

  // Check a write against the rows and the angle before
  task automatic check_write();
    int addr;
    int sweep;
    int last_writer;
    bit lane1;
    logic [LANES*WORD_W-1:0] word;
    logic [WORD_ROWS-1:0] slots;

    addr = int'(acc_addr);
    write_expected :
    assert ((write_addr_q.size() != 0) && (write_word_q.size() != 0))
    else $error("%m: accumulator write of word %0d before its rows or pass", addr);
    if ((write_addr_q.size() != 0) && (write_word_q.size() != 0)) begin
      sweep = write_sweep_q.pop_front();
      lane1 = write_lane1_q.pop_front();
      word  = write_word_q.pop_front();
      slots = write_slots_q.pop_front();
      write_in_order :
      assert ((addr == write_addr_q[0]) && (acc_ce[1] == lane1))
      else
        $error(
            "%m: write of word %0d lanes %b, expected word %0d lanes %b",
            addr,
            acc_ce,
            write_addr_q[0],
            {
              lane1, 1'b1
            }
        );
      void'(write_addr_q.pop_front());
      for (int lane = 0; lane < LANES; lane++) begin
        if (acc_ce[lane]) begin
          last_writer = written_by[lane][addr];
          write_once_per_angle :
          assert (last_writer != sweep)
          else $error("%m: lane %0d word %0d written twice by sweep %0d", lane, addr, sweep);
          write_after_next_angle_read :
          assert ((last_writer == NEVER) || (read_by[lane][addr] == last_writer + 1))
          else
            $error(
                "%m: lane %0d word %0d written by sweep %0d before sweep %0d read it",
                lane,
                addr,
                sweep,
                last_writer + 1
            );
          for (int slot = 0; slot < WORD_ROWS; slot++) begin
            if (slots[slot]) begin
              write_value :
              assert (acc_wdata[lane*WORD_W+slot*ACC_W+:ACC_W]
                  == word[lane*WORD_W+slot*ACC_W+:ACC_W])
              else
                $error(
                    "%m: lane %0d word %0d slot %0d written as %0d, expected %0d",
                    lane,
                    addr,
                    slot,
                    $signed(
                        acc_wdata[lane*WORD_W+slot*ACC_W+:ACC_W]
                    ),
                    $signed(
                        word[lane*WORD_W+slot*ACC_W+:ACC_W]
                    )
                );
            end
          end
          written_by[lane][addr] = sweep;
          stored[lane][addr] = acc_wdata[lane*WORD_W+:WORD_W];
        end
      end
    end
  endtask

  // Check each pixel against the rows
  task automatic check_pixels();
    for (int lane = 0; lane < LANES; lane++) begin
      if (pix_take[lane]) begin
        pixel_expected :
        assert (pixel_q[lane].size() != 0)
        else $error("%m: lane %0d pixel %0d that no row owes", lane, m_pix_data[lane*OUT_W+:OUT_W]);
        if (pixel_q[lane].size() != 0) begin
          pixel_value :
          assert (m_pix_data[lane*OUT_W+:OUT_W] == pixel_q[lane][0])
          else
            $error(
                "%m: lane %0d pixel %0d, expected %0d",
                lane,
                $signed(
                    m_pix_data[lane*OUT_W+:OUT_W]
                ),
                $signed(
                    pixel_q[lane][0]
                )
            );
          void'(pixel_q[lane].pop_front());
        end
      end
    end
  endtask

  // Scoreboard
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      pass_index_q.delete();
      pass_rows_q.delete();
      pass_sweep_q.delete();
      pass_lane1_q.delete();
      pass_first_q.delete();
      pass_last_q.delete();
      read_addr_q.delete();
      read_sweep_q.delete();
      read_lane1_q.delete();
      write_addr_q.delete();
      write_sweep_q.delete();
      write_lane1_q.delete();
      write_word_q.delete();
      write_slots_q.delete();
      sum0_q.delete();
      sum1_q.delete();
      sum_last_q.delete();
      for (int lane = 0; lane < LANES; lane++) begin
        pixel_q[lane].delete();
      end
      for (int lane = 0; lane < LANES; lane++) begin
        for (int word = 0; word < DEPTH; word++) begin
          written_by[lane][word] = NEVER;
          read_by[lane][word] = NEVER;
        end
      end
      sweep_reg = 0;
      expected_pass_reg = 0;
      row_reg = 0;
      job_open_reg = 1'b0;
      saturated_expected_reg = 0;
      quiet_cycles_reg = 0;
      read_pending_reg <= 1'b0;
    end else begin
      if (read_pending_reg) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if ((lane == 0) || read_pending_lane1_reg) begin
            read_data :
            assert (acc_rdata[lane*WORD_W+:WORD_W] == stored[lane][read_pending_addr_reg])
            else $error("%m: lane %0d word %0d read back changed", lane, read_pending_addr_reg);
          end
        end
      end
      read_pending_reg <= acc_read;
      read_pending_addr_reg <= int'(acc_addr);
      read_pending_lane1_reg <= acc_ce[1];
      if (cpass_take) begin
        if (!job_open_reg) begin
          saturated_expected_reg = 0;
        end
        job_open_reg = !s_cpass_data[`ILL_PWB_PD_JOB_LAST];
        take_pass();
      end
      if (sum_take) begin
        sum0_q.push_back(s_sum0);
        sum1_q.push_back(s_sum1);
        sum_last_q.push_back(s_sum_last);
      end
      take_rows();
      if (acc_read) begin
        check_read();
      end
      if (acc_write) begin
        check_write();
      end
      check_pixels();

      // Compare the saturation count once the pixels have drained
      if (cpass_take || sum_take || (m_pix_valid != '0) || (sum0_q.size() != 0)
          || (pixel_q[0].size() != 0) || (pixel_q[1].size() != 0)) begin
        quiet_cycles_reg = 0;
      end else if (quiet_cycles_reg < SETTLE_CYCLES) begin
        quiet_cycles_reg = quiet_cycles_reg + 1;
      end
      if (quiet_cycles_reg == SETTLE_CYCLES) begin
        saturated_count :
        assert (int'(saturated) == saturated_expected_reg)
        else
          $error(
              "%m: %0d pixels counted saturated, expected %0d", saturated, saturated_expected_reg
          );
      end
    end
  end

  default clocking @(posedge aclk);
  endclocking

  default disable iff (!aresetn);

  // Handshakes
  ill_handshake_checker #(
      .DATA_W(`ILL_PWB_PD_W),
      .LATE_FLUSH(1'b1)
  ) u_cpass_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .valid(s_cpass_valid),
      .ready(s_cpass_ready),
      .data(s_cpass_data)
  );

  ill_handshake_checker #(
      .DATA_W(2 * SUM_W + 1),
      .LATE_FLUSH(1'b1)
  ) u_sum_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .valid(s_sum_valid),
      .ready(s_sum_ready),
      .data(sum_row)
  );

  ill_handshake_checker #(
      .DATA_W(OUT_W),
      .LATE_FLUSH(1'b1)
  ) u_pixel0_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .valid(m_pix_valid[0]),
      .ready(m_pix_ready[0]),
      .data(pixel0)
  );

  ill_handshake_checker #(
      .DATA_W(OUT_W),
      .LATE_FLUSH(1'b1)
  ) u_pixel1_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(job_flush),
      .valid(m_pix_valid[1]),
      .ready(m_pix_ready[1]),
      .data(pixel1)
  );

  flush_empties :
  assert property (job_flush |=> (m_pix_valid == '0))
  else $error("%m: pixels offered after a flush");

  // Accumulator port
  lane1_with_lane0 :
  assert property (acc_ce[1] |-> acc_ce[0])
  else $error("%m: lane 1 bank accessed alone");

  entry_push_has_room :
  assert property (entry_push_valid |-> entry_push_ready)
  else $error("%m: read word pushed into a full queue");

  // Words written by one angle and not yet read by the next
  logic [DEPTH-1:0] unread_reg[LANES];
  logic [LANES-1:0] unread;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      unread[lane] = unread_reg[lane][acc_addr];
    end
  end

  always_ff @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      for (int lane = 0; lane < LANES; lane++) begin
        unread_reg[lane] <= '0;
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (acc_ce[lane]) begin
          unread_reg[lane][acc_addr] <= acc_we;
        end
      end
    end
  end

  // Each word alternates between the write of one angle and the read of the next
  read_after_write_landed :
  assert property (acc_read |-> ((acc_ce & ~unread) == '0))
  else
    $error(
        "%m: word %0d read in lanes %b before the previous angle's write landed",
        $sampled(acc_addr),
        $sampled(acc_ce & ~unread)
    );

  write_after_read :
  assert property (acc_write |-> ((acc_ce & unread) == '0))
  else
    $error(
        "%m: word %0d written again in lanes %b before the next angle read it",
        $sampled(acc_addr),
        $sampled(acc_ce & unread)
    );

endmodule
