// AXI4 slave memory with backpressure, errors and protocol checks

module ill_tb_axi_mem
  import ill_tb_pkg::*;
(
    input logic aclk,
    input logic aresetn,
    input logic [3:0] m_axi_arid,
    input logic [39:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic [2:0] m_axi_arsize,
    input logic [1:0] m_axi_arburst,
    input logic [3:0] m_axi_arcache,
    input logic [2:0] m_axi_arprot,
    input logic m_axi_arvalid,
    output logic m_axi_arready,
    output logic [3:0] m_axi_rid,
    output logic [127:0] m_axi_rdata,
    output logic [1:0] m_axi_rresp,
    output logic m_axi_rlast,
    output logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic [3:0] m_axi_awid,
    input logic [39:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic [2:0] m_axi_awsize,
    input logic [1:0] m_axi_awburst,
    input logic [3:0] m_axi_awcache,
    input logic [2:0] m_axi_awprot,
    input logic m_axi_awvalid,
    output logic m_axi_awready,
    input logic [127:0] m_axi_wdata,
    input logic [15:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_wvalid,
    output logic m_axi_wready,
    output logic [3:0] m_axi_bid,
    output logic [1:0] m_axi_bresp,
    output logic m_axi_bvalid,
    input logic m_axi_bready
);

  localparam int MAX_OUTSTANDING = 16;
  localparam int MAX_BEATS = 16;
  localparam int BEAT_BYTES = 16;
  localparam int BOUNDARY = 4096;
  localparam int W_BUFFER_BEATS = 32;
  localparam int CASE_WAIT_CYCLES = 40000;

  typedef struct {
    longint unsigned addr;
    int len;
    int beat;
    longint ready_cycle;
    logic [1:0] resp;
    int error_beat;
  } read_burst_t;

  typedef struct {
    longint unsigned addr;
    int len;
    int beat;
    logic [1:0] resp;
  } write_burst_t;

  typedef struct {
    bit [127:0] data;
    bit [15:0] strb;
    bit last;
    longint cycle;
    longint presented;
  } write_beat_t;

  typedef struct {
    longint ready_cycle;
    logic [1:0] resp;
    longint unsigned addr;
  } write_response_t;

  // Shape, errors and log, shared with the tests
  ill_tb_mem_ctrl ctrl = mem_ctrl;

  // Write data held for the error cases
  bit w_hold_for_error = 1'b0;
  longint error_wait_since = 0;
  bit open_write_hold = 1'b0;
  longint open_write_hold_until = 0;

  read_burst_t read_queue[$];
  write_burst_t write_queue[$];
  write_beat_t write_buffer[$];
  write_response_t response_queue[$];

  // Request order in the shared mode, 1 for a write burst
  bit order_queue[$];

  // Single-beat read errors: 1 fails a middle beat and 2 the last beat of the first read burst of at least three
  // beats after error_beat_after bursts, and error_beat_addr fails the first beat read at that address
  int error_beat_pick = 0;
  int error_beat_after = 0;
  longint unsigned error_beat_addr = 0;

  // Response given to every read beat and write response loaded after the first error, 0 for none
  logic [1:0] error_follow_resp = 2'b00;

  // A failing write response waits until a read burst is outstanding
  bit error_b_after_read = 1'b0;
  longint error_b_wait_since = 0;

  // A failing write response waits for the next read beat, which then fails with error_pair_read_resp, and both
  // are given in one cycle. They go once the read channel has been idle two cycles with rready high, because the
  // master's rready then stays high for one more cycle.
  bit error_pair = 1'b0;
  logic [1:0] error_pair_read_resp = RESP_SLVERR;
  longint error_pair_since = 0;
  int r_idle_cycles = 0;

  // A failing read beat waits until a read address of the master waits for ready, and a failing write response
  // until a write address does. The tests hold the address channel to make this happen.
  bit error_waits_for_request = 1'b0;
  bit hold_write_addresses = 1'b0;
  longint error_request_wait_since = 0;
  bit error_ar_pending = 1'b0;
  bit error_aw_pending = 1'b0;

  // Channel holds set by the tests, and a slave that waits for write data before it takes the address
  bit hold_read_data = 1'b0;
  bit hold_write_data = 1'b0;
  bit hold_write_responses = 1'b0;
  bit aw_after_w = 1'b0;

  // Observations for the memory master tests
  int error_beat_index = -1;
  int error_burst_beats = 0;
  int follow_read_errors = 0;
  int follow_write_errors = 0;
  int w_beats_before_aw = 0;
  int aw_after_w_releases = 0;
  longint aw_wait_since = 0;
  bit read_part_returned = 1'b0;
  int responses_waiting = 0;
  longint errors_met_cycle = 0;
  longint unsigned errors_met_read_addr = 0;
  longint unsigned errors_met_write_addr = 0;

  // Channel tracking
  bit ar_waiting = 1'b0;
  bit aw_waiting = 1'b0;
  bit w_waiting = 1'b0;
  longint w_presented = 0;
  logic [63:0] ar_held;
  logic [63:0] aw_held;
  logic [144:0] w_held;
  bit r_present = 1'b0;
  bit b_present = 1'b0;

  initial begin
    m_axi_arready = 1'b0;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    m_axi_rvalid = 1'b0;
    m_axi_rid = '0;
    m_axi_rdata = '0;
    m_axi_rresp = '0;
    m_axi_rlast = 1'b0;
    m_axi_bvalid = 1'b0;
    m_axi_bid = '0;
    m_axi_bresp = '0;
  end

  task automatic protocol_error(input string message);
    ctrl.protocol_errors++;
    $error("axi: cycle %0d: %s", ctrl.cycle, message);
  endtask

  function automatic bit chance(input int percent);
    return ($urandom_range(0, 99) < percent);
  endfunction

  function automatic bit in_error_range(input longint unsigned addr, input int len);
    longint unsigned last;
    last = addr + longint'(BEAT_BYTES * (len + 1)) - 1;
    return (addr < ctrl.error_range_hi) && (last >= ctrl.error_range_lo);
  endfunction

  // Check one address request of the master
  task automatic check_request(input string name, input logic [3:0] id, input logic [39:0] addr,
                               input logic [7:0] len, input logic [2:0] size, input logic [1:0] burst,
                               input logic [3:0] cache, input logic [2:0] prot);
    longint unsigned first;
    longint unsigned last;
    first = longint'(addr);
    last = first + longint'(BEAT_BYTES) * (longint'(len) + 1) - 1;
    if (id !== 4'd0) protocol_error($sformatf("%s id %0d, not 0", name, id));
    if (len > 8'(MAX_BEATS - 1)) protocol_error($sformatf("%s len %0d above 15", name, len));
    if (addr[3:0] !== 4'd0) protocol_error($sformatf("%s address %h not 16-byte aligned", name, addr));
    if ((first / BOUNDARY) != (last / BOUNDARY)) begin
      protocol_error($sformatf("%s burst %h + %0d beats crosses a 4 KB boundary", name, addr, len + 1));
    end
    if (size !== 3'd4) protocol_error($sformatf("%s size %0d, not 16 bytes", name, size));
    if (burst !== 2'b01) protocol_error($sformatf("%s burst type %b, not INCR", name, burst));
    if (cache !== 4'b0011) protocol_error($sformatf("%s cache %b, not 0011", name, cache));
    if (prot !== 3'd0) protocol_error($sformatf("%s prot %b, not 0", name, prot));
  endtask

  // Note the first error response that the master takes
  task automatic note_error(input bit is_write, input logic [1:0] resp, input longint unsigned addr);
    if (ctrl.error_seen) return;
    ctrl.error_seen = 1'b1;
    ctrl.error_cycle = ctrl.cycle;
    ctrl.error_write = is_write;
    ctrl.error_seen_resp = resp;
    ctrl.error_addr = addr;
    ctrl.error_log_index = ctrl.write_log.size();
    ctrl.error_beat_presented = m_axi_wvalid && !m_axi_wready;
    ctrl.error_owed_beats = 0;
    foreach (write_queue[i]) ctrl.error_owed_beats += write_queue[i].len + 1 - write_queue[i].beat;
    ctrl.error_owed_beats -= write_buffer.size();
    $display("axi: cycle %0d: %s error %b at %h, %0d write beats owed, %s", ctrl.cycle,
             is_write ? "write" : "read", resp, addr, ctrl.error_owed_beats,
             ctrl.error_beat_presented ? "a beat presented" : "no beat presented");
    if (ctrl.watch_hi > ctrl.watch_lo) begin
      int size;
      size = int'(ctrl.watch_hi - ctrl.watch_lo);
      ctrl.watch_copy = new[size];
      for (longint unsigned a = ctrl.watch_lo; a < ctrl.watch_hi; a += 8) begin
        longint unsigned word;
        int base;
        word = ste_mem_read64(a);
        base = int'(a - ctrl.watch_lo);
        for (int b = 0; b < 8; b++) begin
          if (base + b < size) ctrl.watch_copy[base+b] = word[8*b+:8];
        end
      end
    end
  endtask

  // Pair buffered write beats with their bursts
  task automatic pair_writes();
    write_beat_t beat;
    write_entry_t entry;
    write_response_t response;
    longint unsigned beat_addr;
    while ((write_buffer.size() > 0) && (write_queue.size() > 0)) begin
      beat = write_buffer.pop_front();
      beat_addr = write_queue[0].addr + longint'(BEAT_BYTES * write_queue[0].beat);
      if (beat.last != (write_queue[0].beat == write_queue[0].len)) begin
        protocol_error($sformatf("wlast %0d on beat %0d of a %0d-beat burst at %h", beat.last,
                                 write_queue[0].beat, write_queue[0].len + 1, write_queue[0].addr));
      end
      entry.cycle = beat.cycle;
      entry.presented = beat.presented;
      entry.addr = beat_addr;
      entry.data = beat.data;
      entry.strb = beat.strb;
      entry.committed = (write_queue[0].resp == RESP_OKAY);
      entry.after_error = ctrl.error_seen && (beat.cycle > ctrl.error_cycle);
      if (entry.committed && (beat.strb != 16'd0)) ste_mem_write_beat(beat_addr, beat.data, beat.strb);
      ctrl.write_log.push_back(entry);
      ctrl.write_beats++;
      write_queue[0].beat++;
      if (write_queue[0].beat > write_queue[0].len) begin
        response.ready_cycle = ctrl.cycle + longint'($urandom_range(ctrl.b_delay_min, ctrl.b_delay_max));
        response.resp = write_queue[0].resp;
        response.addr = write_queue[0].addr;
        if ((response_queue.size() > 0) &&
            (response.ready_cycle < response_queue[response_queue.size()-1].ready_cycle)) begin
          response.ready_cycle = response_queue[response_queue.size()-1].ready_cycle;
        end
        response_queue.push_back(response);
        void'(write_queue.pop_front());
      end
    end
  endtask

  // Retire the oldest request of the shared queue, which must be of the kind that finished
  task automatic retire_order(input bit is_write);
    if ((order_queue.size() == 0) || (order_queue[0] != is_write)) begin
      protocol_error($sformatf("shared queue: %s finished out of order", is_write ? "write" : "read"));
      return;
    end
    void'(order_queue.pop_front());
  endtask

  // Drop everything in flight, as the interconnect does in reset
  task automatic reset_state();
    read_queue.delete();
    write_queue.delete();
    write_buffer.delete();
    response_queue.delete();
    order_queue.delete();
    ctrl.reads_outstanding = 0;
    ctrl.writes_outstanding = 0;
    ar_waiting = 1'b0;
    aw_waiting = 1'b0;
    w_waiting = 1'b0;
    r_present = 1'b0;
    b_present = 1'b0;
    ctrl.error_seen = 1'b0;
    w_hold_for_error = 1'b0;
    error_wait_since = 0;
    open_write_hold = 1'b0;
    ctrl.write_stall_until = 0;
    m_axi_arready <= 1'b0;
    m_axi_awready <= 1'b0;
    m_axi_wready <= 1'b0;
    m_axi_rvalid <= 1'b0;
    m_axi_rlast <= 1'b0;
    m_axi_bvalid <= 1'b0;
  endtask

  always @(posedge aclk) begin
    read_burst_t read_burst;
    write_burst_t write_burst;
    write_beat_t beat;
    bit [127:0] data;
    bit write_stalled;
    bit read_turn;
    bit write_turn;
    bit error_waiting;
    bit read_error_held;
    bit part_sent;
    bit response_go;
    bit pair_wait;
    bit pair_go;
    bit read_error_taken;
    longint unsigned read_error_addr;

    ctrl.cycle++;
    if (aresetn !== 1'b1) begin
      reset_state();
    end else begin
      // Unknown controls
      if ($isunknown({m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready})) begin
        protocol_error("master valid or ready unknown");
      end

      // Read responses taken
      read_error_taken = m_axi_rvalid && m_axi_rready && (m_axi_rresp != RESP_OKAY);
      r_idle_cycles = m_axi_rvalid ? 0 : r_idle_cycles + 1;
      if (m_axi_rvalid && m_axi_rready) begin
        ctrl.read_beats++;
        read_error_addr = read_queue[0].addr;
        if ((m_axi_rresp != RESP_OKAY) && !ctrl.error_seen) begin
          error_beat_index = read_queue[0].beat;
          error_burst_beats = read_queue[0].len + 1;
        end
        if (m_axi_rresp != RESP_OKAY) note_error(1'b0, m_axi_rresp, read_queue[0].addr);
        if ((m_axi_rresp != RESP_OKAY) && (ctrl.error_cycle == ctrl.cycle)) begin
          error_ar_pending = m_axi_arvalid && !m_axi_arready;
          error_aw_pending = m_axi_awvalid && !m_axi_awready;
        end
        read_queue[0].beat++;
        r_present = 1'b0;
        if (read_queue[0].beat > read_queue[0].len) begin
          void'(read_queue.pop_front());
          ctrl.reads_outstanding--;
          if (ctrl.shared_queue) retire_order(1'b0);
        end
      end

      // Write responses taken
      if (m_axi_bvalid && m_axi_bready) begin
        if (m_axi_bresp != RESP_OKAY) note_error(1'b1, m_axi_bresp, response_queue[0].addr);
        if ((m_axi_bresp != RESP_OKAY) && read_error_taken && (errors_met_cycle == 0)) begin
          errors_met_cycle = ctrl.cycle;
          errors_met_read_addr = read_error_addr;
          errors_met_write_addr = response_queue[0].addr;
          $display("axi: cycle %0d: read error %b at %h and write error %b at %h taken in the same cycle", ctrl.cycle,
                   m_axi_rresp, read_error_addr, m_axi_bresp, response_queue[0].addr);
        end
        if ((m_axi_bresp != RESP_OKAY) && (ctrl.error_cycle == ctrl.cycle)) begin
          error_ar_pending = m_axi_arvalid && !m_axi_arready;
          error_aw_pending = m_axi_awvalid && !m_axi_awready;
        end
        void'(response_queue.pop_front());
        ctrl.writes_outstanding--;
        b_present = 1'b0;
        if (ctrl.shared_queue) retire_order(1'b1);
      end

      // Read address channel
      if (m_axi_arvalid) begin
        if (!ar_waiting) begin
          if (ctrl.error_seen && (ctrl.cycle > ctrl.error_cycle)) begin
            protocol_error($sformatf("read burst at %h issued after the error at cycle %0d", m_axi_araddr,
                                     ctrl.error_cycle));
          end
        end else if ({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot} !== ar_held) begin
          protocol_error("read address changed while waiting for arready");
        end
      end else if (ar_waiting) begin
        protocol_error("arvalid dropped before arready");
      end
      ar_held = {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot};
      ar_waiting = m_axi_arvalid && !m_axi_arready;
      if (m_axi_arvalid && m_axi_arready) begin
        check_request("read", m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache,
                      m_axi_arprot);
        if (ctrl.reads_outstanding >= MAX_OUTSTANDING) begin
          protocol_error($sformatf("read burst at %h with %0d reads outstanding", m_axi_araddr, ctrl.reads_outstanding));
        end
        ctrl.read_bursts++;
        if (write_queue.size() + response_queue.size() > 0) ctrl.reads_during_writes++;
        read_burst.addr = longint'(m_axi_araddr);
        read_burst.len = int'(m_axi_arlen);
        read_burst.beat = 0;
        read_burst.ready_cycle = ctrl.cycle + longint'($urandom_range(ctrl.read_latency_min, ctrl.read_latency_max));
        if ((read_queue.size() > 0) && (read_burst.ready_cycle < read_queue[read_queue.size()-1].ready_cycle)) begin
          read_burst.ready_cycle = read_queue[read_queue.size()-1].ready_cycle;
        end
        read_burst.resp = RESP_OKAY;
        if ((ctrl.error_read_burst != 0) && (ctrl.read_bursts == ctrl.error_read_burst)) read_burst.resp = ctrl.error_resp;
        if (ctrl.error_range_read && in_error_range(read_burst.addr, read_burst.len)) read_burst.resp = ctrl.error_resp;
        read_burst.error_beat = -1;
        if ((error_beat_addr != 0) && (error_beat_addr >= read_burst.addr) &&
            (error_beat_addr < read_burst.addr + longint'(BEAT_BYTES * (read_burst.len + 1)))) begin
          read_burst.error_beat = int'((error_beat_addr - read_burst.addr) / BEAT_BYTES);
          error_beat_addr = 0;
        end
        if ((error_beat_pick != 0) && (ctrl.read_bursts > error_beat_after) && (read_burst.len >= 2)) begin
          read_burst.error_beat = (error_beat_pick == 1) ? (read_burst.len + 1) / 2 : read_burst.len;
          error_beat_pick = 0;
        end
        if (read_burst.error_beat >= 0) begin
          $display("axi: cycle %0d: beat %0d of the %0d-beat read burst at %h will fail", ctrl.cycle,
                   read_burst.error_beat, read_burst.len + 1, read_burst.addr);
        end
        read_queue.push_back(read_burst);
        if (ctrl.shared_queue) begin
          foreach (order_queue[i]) begin
            if (order_queue[i]) begin
              ctrl.reads_behind_writes++;
              break;
            end
          end
          order_queue.push_back(1'b0);
        end
        ctrl.reads_outstanding++;
        if (ctrl.reads_outstanding > ctrl.reads_outstanding_max) ctrl.reads_outstanding_max = ctrl.reads_outstanding;
      end

      // Write address channel
      if (m_axi_awvalid) begin
        if (!aw_waiting) begin
          if (ctrl.error_seen && (ctrl.cycle > ctrl.error_cycle)) begin
            protocol_error($sformatf("write burst at %h issued after the error at cycle %0d", m_axi_awaddr,
                                     ctrl.error_cycle));
          end
        end else if ({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot} !== aw_held) begin
          protocol_error("write address changed while waiting for awready");
        end
      end else if (aw_waiting) begin
        protocol_error("awvalid dropped before awready");
      end
      aw_held = {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot};
      aw_waiting = m_axi_awvalid && !m_axi_awready;
      if (m_axi_awvalid && m_axi_awready) begin
        check_request("write", m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache,
                      m_axi_awprot);
        if (ctrl.writes_outstanding >= MAX_OUTSTANDING) begin
          protocol_error($sformatf("write burst at %h with %0d writes outstanding", m_axi_awaddr, ctrl.writes_outstanding));
        end
        ctrl.write_bursts++;
        write_burst.addr = longint'(m_axi_awaddr);
        write_burst.len = int'(m_axi_awlen);
        write_burst.beat = 0;
        write_burst.resp = RESP_OKAY;
        if ((ctrl.error_write_burst != 0) && (ctrl.write_bursts == ctrl.error_write_burst)) write_burst.resp = ctrl.error_resp;
        if (ctrl.error_range_write && in_error_range(write_burst.addr, write_burst.len)) write_burst.resp = ctrl.error_resp;
        write_queue.push_back(write_burst);
        if (ctrl.shared_queue) order_queue.push_back(1'b1);
        ctrl.writes_outstanding++;
        if (ctrl.writes_outstanding > ctrl.writes_outstanding_max) ctrl.writes_outstanding_max = ctrl.writes_outstanding;
        if ((ctrl.write_stall_at_burst != 0) && (ctrl.write_bursts == ctrl.write_stall_at_burst)) begin
          ctrl.write_stall_until = ctrl.cycle + longint'(ctrl.write_stall_cycles);
          $display("axi: cycle %0d: write channel stalled for %0d cycles", ctrl.cycle, ctrl.write_stall_cycles);
        end
      end

      // Write data channel
      if (m_axi_wvalid) begin
        if (!w_waiting) begin
          w_presented = ctrl.cycle;
        end else if ({m_axi_wdata, m_axi_wstrb, m_axi_wlast} !== w_held) begin
          protocol_error("write data changed while waiting for wready");
        end
      end else if (w_waiting) begin
        protocol_error("wvalid dropped before wready");
      end
      w_held = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
      w_waiting = m_axi_wvalid && !m_axi_wready;
      if (m_axi_wvalid && m_axi_wready) begin
        if (ctrl.error_seen && (w_presented > ctrl.error_cycle) && (m_axi_wstrb != 16'd0)) begin
          protocol_error($sformatf("write beat with strobes %h presented after the error at cycle %0d", m_axi_wstrb,
                                   ctrl.error_cycle));
        end
        begin
          int claimed;
          claimed = -write_buffer.size();
          foreach (write_queue[i]) claimed += write_queue[i].len + 1 - write_queue[i].beat;
          if (claimed <= 0) w_beats_before_aw++;
        end
        beat.data = m_axi_wdata;
        beat.strb = m_axi_wstrb;
        beat.last = m_axi_wlast;
        beat.cycle = ctrl.cycle;
        beat.presented = w_presented;
        write_buffer.push_back(beat);
      end
      pair_writes();
      part_sent = (write_queue.size() > 0) && (write_queue[0].beat > 0);

      // Hold the write data of a part-sent burst until a read burst has failed, so the read error meets it
      if (ctrl.error_read_on_open_write && !open_write_hold && !ctrl.error_seen && part_sent) begin
        open_write_hold = 1'b1;
        open_write_hold_until = ctrl.cycle + CASE_WAIT_CYCLES;
        $display("axi: cycle %0d: write data held with the burst at %h part-sent until a read burst fails", ctrl.cycle,
                 write_queue[0].addr);
      end
      if (open_write_hold && ctrl.error_seen) open_write_hold = 1'b0;
      if (open_write_hold && (ctrl.cycle > open_write_hold_until)) begin
        $display("axi: cycle %0d: no read burst started in %0d cycles, write data released and no error given",
                 ctrl.cycle, CASE_WAIT_CYCLES);
        open_write_hold = 1'b0;
        ctrl.error_read_on_open_write = 1'b0;
      end

      // Outstanding writes are the bursts without their response
      if (ctrl.writes_outstanding != write_queue.size() + response_queue.size()) begin
        protocol_error("write bookkeeping lost a burst");
      end

      // Next read beat, in the shared mode only once every earlier request has finished
      read_turn = !ctrl.shared_queue || ((order_queue.size() > 0) && !order_queue[0]);
      if (!r_present && (read_queue.size() > 0) && (read_queue[0].ready_cycle <= ctrl.cycle) && !read_turn) begin
        ctrl.read_cycles_held++;
      end
      read_error_held = 1'b0;
      if (error_waits_for_request && !ctrl.error_seen && !r_present && (read_queue.size() > 0) &&
          ((read_queue[0].resp != RESP_OKAY) || (read_queue[0].beat == read_queue[0].error_beat))) begin
        if (error_request_wait_since == 0) error_request_wait_since = ctrl.cycle;
        read_error_held = !ar_waiting;
        if (ctrl.cycle > error_request_wait_since + CASE_WAIT_CYCLES) begin
          $display("axi: cycle %0d: no address waited in %0d cycles, read error given anyway", ctrl.cycle,
                   CASE_WAIT_CYCLES);
          error_waits_for_request = 1'b0;
          read_error_held = 1'b0;
        end
      end

      // Hold the read data and the failing write response until both can go in one cycle
      pair_wait = error_pair && !ctrl.error_seen && !b_present && (response_queue.size() > 0) &&
          (response_queue[0].resp != RESP_OKAY) && (response_queue[0].ready_cycle <= ctrl.cycle);
      pair_go = 1'b0;
      if (pair_wait) begin
        if (error_pair_since == 0) error_pair_since = ctrl.cycle;
        pair_go = !r_present && read_turn && !hold_read_data && !hold_write_responses && (read_queue.size() > 0) &&
            (read_queue[0].ready_cycle <= ctrl.cycle) && (r_idle_cycles >= 2) && m_axi_rready;
        if (pair_go) begin
          error_pair = 1'b0;
          $display("axi: cycle %0d: beat %0d of the read burst at %h fails with the write burst at %h",
                   ctrl.cycle, read_queue[0].beat, read_queue[0].addr, response_queue[0].addr);
        end else if (ctrl.cycle > error_pair_since + CASE_WAIT_CYCLES) begin
          $display("axi: cycle %0d: no read beat could meet the write error in %0d cycles, write error given alone",
                   ctrl.cycle, CASE_WAIT_CYCLES);
          error_pair = 1'b0;
          pair_wait = 1'b0;
        end
      end
      if (!r_present && read_turn && !hold_read_data && !read_error_held && !(pair_wait && !pair_go) &&
          (read_queue.size() > 0) && (read_queue[0].ready_cycle <= ctrl.cycle) &&
          (pair_go || chance(ctrl.r_valid_percent))) begin
        // Fail a read burst that starts while a write burst is part-sent
        if (ctrl.error_read_on_open_write && (read_queue[0].beat == 0) && (write_queue.size() > 0) &&
            (write_queue[0].beat > 0)) begin
          read_queue[0].resp = ctrl.error_resp;
          ctrl.error_read_on_open_write = 1'b0;
        end
        read_burst = read_queue[0];
        if (read_burst.beat == read_burst.error_beat) read_burst.resp = ctrl.error_resp;
        if (pair_go) read_burst.resp = error_pair_read_resp;
        if ((error_follow_resp != RESP_OKAY) && ctrl.error_seen && (ctrl.cycle > ctrl.error_cycle)) begin
          read_burst.resp = error_follow_resp;
          follow_read_errors++;
        end
        if (read_burst.resp == RESP_OKAY) begin
          ste_mem_read_beat(read_burst.addr + longint'(BEAT_BYTES * read_burst.beat), data);
        end else begin
          data = {$urandom, $urandom, $urandom, $urandom};
        end
        m_axi_rdata <= data;
        m_axi_rresp <= read_burst.resp;
        m_axi_rlast <= (read_burst.beat == read_burst.len);
        m_axi_rid <= 4'd0;
        r_present = 1'b1;
      end
      m_axi_rvalid <= r_present;
      read_part_returned = (read_queue.size() > 0) && (read_queue[0].beat > 0);

      // With a write data hold armed, an error response waits until a later burst is part-sent and its next beat
      // is presented and held. The hold then lasts error_w_hold cycles past the error.
      error_waiting = 1'b0;
      if ((ctrl.error_w_hold != 0) && !ctrl.error_seen) begin
        foreach (response_queue[i]) error_waiting |= (response_queue[i].resp != RESP_OKAY);
      end
      if (error_waiting && part_sent && (error_wait_since == 0)) begin
        w_hold_for_error = 1'b1;
        error_wait_since = ctrl.cycle;
        $display("axi: cycle %0d: write data held with the burst at %h part-sent, error response waiting", ctrl.cycle,
                 write_queue[0].addr);
      end
      response_go = 1'b1;
      if (error_waiting && (response_queue[0].resp != RESP_OKAY)) begin
        response_go = w_hold_for_error && m_axi_wvalid && !m_axi_wready;
        if ((error_wait_since != 0) && (ctrl.cycle > error_wait_since + CASE_WAIT_CYCLES)) begin
          $display("axi: cycle %0d: no write beat presented in %0d cycles, error response given anyway", ctrl.cycle,
                   CASE_WAIT_CYCLES);
          response_go = 1'b1;
          w_hold_for_error = 1'b0;
        end
      end

      // Hold a failing write response until a read burst is outstanding, or give up after a long wait
      if (error_b_after_read && !ctrl.error_seen && (response_queue.size() > 0) &&
          (response_queue[0].resp != RESP_OKAY) && (response_queue[0].ready_cycle <= ctrl.cycle)) begin
        if (error_b_wait_since == 0) error_b_wait_since = ctrl.cycle;
        if (ctrl.reads_outstanding == 0) response_go = 1'b0;
        if (ctrl.cycle > error_b_wait_since + CASE_WAIT_CYCLES) begin
          $display("axi: cycle %0d: no read burst outstanding in %0d cycles, write error response given anyway",
                   ctrl.cycle, CASE_WAIT_CYCLES);
          response_go = 1'b1;
          error_b_after_read = 1'b0;
        end
      end

      // Hold a failing write response until an address waits for ready
      if (error_waits_for_request && !ctrl.error_seen && !b_present && (response_queue.size() > 0) &&
          (response_queue[0].resp != RESP_OKAY) && (response_queue[0].ready_cycle <= ctrl.cycle)) begin
        if (error_request_wait_since == 0) error_request_wait_since = ctrl.cycle;
        if (!aw_waiting) response_go = 1'b0;
        if (ctrl.cycle > error_request_wait_since + CASE_WAIT_CYCLES) begin
          $display("axi: cycle %0d: no address waited in %0d cycles, write error response given anyway", ctrl.cycle,
                   CASE_WAIT_CYCLES);
          error_waits_for_request = 1'b0;
          response_go = 1'b1;
        end
      end

      // Next write response
      if (pair_wait && !pair_go) response_go = 1'b0;
      if (!b_present && response_go && !hold_write_responses && (response_queue.size() > 0) &&
          (response_queue[0].ready_cycle <= ctrl.cycle) && (pair_go || chance(ctrl.b_valid_percent))) begin
        m_axi_bresp <= response_queue[0].resp;
        if ((error_follow_resp != RESP_OKAY) && ctrl.error_seen && (ctrl.cycle > ctrl.error_cycle)) begin
          m_axi_bresp <= error_follow_resp;
          follow_write_errors++;
        end
        m_axi_bid <= 4'd0;
        b_present = 1'b1;
      end
      m_axi_bvalid <= b_present;
      responses_waiting = response_queue.size();
      if (w_hold_for_error && ctrl.error_seen && (ctrl.cycle > ctrl.error_cycle + longint'(ctrl.error_w_hold))) begin
        w_hold_for_error = 1'b0;
      end
      if (!error_waiting && !ctrl.error_seen) begin
        w_hold_for_error = 1'b0;
        error_wait_since = 0;
      end

      // Open bursts, for tests that wait for traffic in flight
      ctrl.open_write_bursts = write_queue.size();
      ctrl.write_part_sent = (write_queue.size() > 0) && (write_queue[0].beat > 0);

      // Ready for the next ctrl.cycle
      write_stalled = ctrl.hold_writes || (ctrl.cycle < ctrl.write_stall_until);
      m_axi_arready <= !ctrl.hold_reads && chance(ctrl.ar_ready_percent);
      m_axi_awready <= !write_stalled && chance(ctrl.aw_ready_percent) && (!aw_after_w || (write_buffer.size() > 0)) &&
          !hold_write_addresses;

      // A slave that waits for write data gives up after a long wait, so the test fails rather than hangs
      if (aw_after_w && m_axi_awvalid && !m_axi_awready && (write_buffer.size() == 0)) begin
        if (aw_wait_since == 0) aw_wait_since = ctrl.cycle;
        if (ctrl.cycle > aw_wait_since + CASE_WAIT_CYCLES) begin
          $display("axi: cycle %0d: no write beat came ahead of the address in %0d cycles, address taken without it",
                   ctrl.cycle, CASE_WAIT_CYCLES);
          aw_after_w = 1'b0;
          aw_after_w_releases++;
        end
      end else begin
        aw_wait_since = 0;
      end

      // In the shared mode write data is taken only for the oldest request, once it is a write
      write_turn = !ctrl.shared_queue ||
          ((order_queue.size() > 0) && order_queue[0] && (write_queue.size() > 0) && (response_queue.size() == 0));
      if (m_axi_wvalid && !write_turn) ctrl.write_cycles_held++;
      m_axi_wready <= !write_stalled && !w_hold_for_error && !open_write_hold && !hold_write_data && write_turn &&
          (write_buffer.size() < W_BUFFER_BEATS) && chance(ctrl.w_ready_percent);
    end
  end

  // Check the master's outputs are low in reset
  always @(negedge aclk) begin
    if (aresetn === 1'b0) begin
      if ({m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready} !== 5'b0) begin
        protocol_error("master valid or ready not low in reset");
      end
    end
  end

  // Handshake properties of the master
  property p_ar_hold;
    @(posedge aclk) disable iff (!aresetn) m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_araddr) && $stable(m_axi_arlen);
  endproperty
  property p_aw_hold;
    @(posedge aclk) disable iff (!aresetn) m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awaddr) && $stable(m_axi_awlen);
  endproperty
  property p_w_hold;
    @(posedge aclk) disable iff (!aresetn) m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata) && $stable(m_axi_wstrb) && $stable(m_axi_wlast);
  endproperty
  property p_ar_len;
    @(posedge aclk) disable iff (!aresetn) m_axi_arvalid |-> (m_axi_arlen < 8'd16) && (m_axi_araddr[3:0] == 4'd0);
  endproperty
  property p_aw_len;
    @(posedge aclk) disable iff (!aresetn) m_axi_awvalid |-> (m_axi_awlen < 8'd16) && (m_axi_awaddr[3:0] == 4'd0);
  endproperty

  a_ar_hold :
  assert property (p_ar_hold)
  else protocol_error("assertion: read request not held until arready");
  a_aw_hold :
  assert property (p_aw_hold)
  else protocol_error("assertion: write request not held until awready");
  a_w_hold :
  assert property (p_w_hold)
  else protocol_error("assertion: write beat not held until wready");
  a_ar_len :
  assert property (p_ar_len)
  else protocol_error("assertion: read burst too long or unaligned");
  a_aw_len :
  assert property (p_aw_len)
  else protocol_error("assertion: write burst too long or unaligned");

endmodule
