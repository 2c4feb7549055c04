// AXI4 slave memory with backpressure, errors and port checks

module ill_pwb_tb_mem
  import ill_pwb_tb_pkg::*;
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
  localparam int BOUNDARY = 4096;

  typedef struct {
    longint unsigned addr;
    int beats;
    int beat;
    longint unsigned ready_cycle;
    logic [1:0] resp;
    int error_beat;
  } read_burst_t;

  typedef struct {
    longint unsigned addr;
    int beats;
    int beat;
    logic [1:0] resp;
  } write_burst_t;

  typedef struct {
    bit [127:0] data;
    bit [15:0] strb;
    bit last;
    longint unsigned presented;
  } write_beat_t;

  typedef struct {
    longint unsigned ready_cycle;
    logic [1:0] resp;
    longint unsigned addr;
  } write_response_t;

  // Traffic shape, set by the tests
  int ar_ready_percent = 100;
  int aw_ready_percent = 100;
  int w_ready_percent = 100;
  int r_valid_percent = 100;
  int b_valid_percent = 100;
  int read_latency_min = 2;
  int read_latency_max = 2;
  int write_latency_min = 1;
  int write_latency_max = 1;

  // Long stalls: a channel starts one with this chance per mille each cycle
  int stall_per_mille = 0;
  int stall_min = 200;
  int stall_max = 2000;

  // Channel held off until this cycle: AR, R, AW, W, B
  longint unsigned hold_until[5] = '{default: 0};

  // Error injection: burst number counted from arming, or -1
  int read_error_burst = -1;
  logic [1:0] read_error_resp = RESP_SLVERR;
  int write_error_burst = -1;
  logic [1:0] write_error_resp = RESP_SLVERR;
  bit error_same_cycle = 1'b0;
  int error_wait_limit = 20000;
  int error_wait_cycles = 0;
  int read_bursts_since_arm = 0;
  int write_bursts_since_arm = 0;

  // First error response taken by the master
  bit error_seen = 1'b0;
  bit error_rules = 1'b0;
  longint unsigned error_cycle;
  longint unsigned error_addr;
  logic [1:0] error_resp;
  bit error_write;
  bit error_both_same_cycle = 1'b0;

  // Statistics
  longint unsigned read_bursts = 0;
  longint unsigned write_bursts = 0;
  longint unsigned write_beats = 0;
  longint unsigned zero_strobe_beats = 0;
  int max_reads_outstanding = 0;
  int max_writes_outstanding = 0;
  longint unsigned ar_stall_cycles = 0;
  longint unsigned w_stall_cycles = 0;
  longint unsigned last_traffic_cycle = 0;

  read_burst_t reads[$];
  write_burst_t writes[$];
  write_beat_t beats[$];
  write_response_t responses[$];
  int reads_outstanding = 0;
  int writes_outstanding = 0;

  longint unsigned stall_end[5] = '{default: 0};
  bit ar_was_waiting = 1'b0;
  bit aw_was_waiting = 1'b0;
  bit w_was_waiting = 1'b0;
  longint unsigned ar_presented = 0;
  longint unsigned aw_presented = 0;
  longint unsigned w_presented = 0;
  bit read_error_pending = 1'b0;
  bit write_error_pending = 1'b0;

  initial begin
    m_axi_arready = 1'b0;
    m_axi_rid = '0;
    m_axi_rdata = '0;
    m_axi_rresp = '0;
    m_axi_rlast = 1'b0;
    m_axi_rvalid = 1'b0;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    m_axi_bid = '0;
    m_axi_bresp = '0;
    m_axi_bvalid = 1'b0;
  end

  // Arm an error on the burst-th read or write burst from now
  function automatic void arm_read_error(int burst, logic [1:0] resp);
    read_bursts_since_arm = 0;
    read_error_burst = burst;
    read_error_resp = resp;
  endfunction

  function automatic void arm_write_error(int burst, logic [1:0] resp);
    write_bursts_since_arm = 0;
    write_error_burst = burst;
    write_error_resp = resp;
  endfunction

  function automatic void clear_error();
    read_error_burst = -1;
    write_error_burst = -1;
    error_same_cycle = 1'b0;
    error_seen = 1'b0;
    error_rules = 1'b0;
    error_both_same_cycle = 1'b0;
  endfunction

  function automatic void set_backpressure(int percent);
    ar_ready_percent = percent;
    aw_ready_percent = percent;
    w_ready_percent = percent;
    r_valid_percent = percent;
    b_valid_percent = percent;
  endfunction

  function automatic void set_latency(int read_min, int read_max, int write_min, int write_max);
    read_latency_min = read_min;
    read_latency_max = read_max;
    write_latency_min = write_min;
    write_latency_max = write_max;
  endfunction

  function automatic bit idle();
    return reads.size() == 0 && writes.size() == 0 && beats.size() == 0 &&
        responses.size() == 0 && !m_axi_rvalid && !m_axi_bvalid;
  endfunction

  // Decide whether a channel may move this cycle
  function automatic bit open_gate(int channel, int percent);
    if (cycle < hold_until[channel] || cycle < stall_end[channel]) return 1'b0;
    if (stall_per_mille > 0 && $urandom_range(999, 0) < stall_per_mille) begin
      stall_end[channel] = cycle + $urandom_range(stall_max, stall_min);
      return 1'b0;
    end
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic int pick(int low, int high);
    return (high <= low) ? low : $urandom_range(high, low);
  endfunction

  // Check one request's fields
  function automatic void check_request(string name, longint unsigned addr, int len, logic [3:0] id,
                                        logic [2:0] size, logic [1:0] burst, logic [3:0] cache,
                                        logic [2:0] prot);
    check(addr[3:0] == 4'd0, $sformatf("%s burst at 0x%010x is not 16-byte aligned", name, addr));
    check(len < MAX_BEATS, $sformatf("%s burst at 0x%010x has %0d beats", name, addr, len + 1));
    check((addr % BOUNDARY) + 16 * (len + 1) <= BOUNDARY,
          $sformatf("%s burst at 0x%010x of %0d beats crosses a 4 KB boundary", name, addr, len + 1));
    check(id == 4'd0 && size == 3'd4 && burst == 2'b01 && cache == 4'b0011 && prot == 3'd0,
          $sformatf("%s burst at 0x%010x has id %0d size %0d burst %0d cache %0d prot %0d", name,
                    addr, id, size, burst, cache, prot));
  endfunction

  // Read address channel
  always @(posedge aclk) begin
    if (!aresetn) begin
      m_axi_arready <= 1'b0;
      reads.delete();
      reads_outstanding = 0;
      ar_was_waiting = 1'b0;
    end else begin
      if (m_axi_arvalid && !ar_was_waiting) ar_presented = cycle;
      if (m_axi_arvalid && m_axi_arready) begin
        read_burst_t burst;
        int verdict;
        check_request("read", m_axi_araddr, m_axi_arlen, m_axi_arid, m_axi_arsize, m_axi_arburst,
                      m_axi_arcache, m_axi_arprot);
        check(!(error_rules && ar_presented > error_cycle),
              $sformatf("read burst at 0x%010x was first presented at cycle %0d, after the error response at cycle %0d",
                        m_axi_araddr, ar_presented, error_cycle));
        check(reads_outstanding < MAX_OUTSTANDING,
              $sformatf("read burst at 0x%010x makes %0d outstanding", m_axi_araddr,
                        reads_outstanding + 1));
        verdict = pwb_tb_read_check(m_axi_araddr, m_axi_arlen + 1);
        check(verdict >= 0,
              $sformatf("read burst at 0x%010x of %0d beats touches a beat outside the descriptor and the recorded samples of its band's fill",
                        m_axi_araddr, m_axi_arlen + 1));
        burst.addr = m_axi_araddr;
        burst.beats = m_axi_arlen + 1;
        burst.beat = 0;
        burst.ready_cycle = cycle + pick(read_latency_min, read_latency_max);
        burst.resp = RESP_OKAY;
        burst.error_beat = burst.beats;
        if (read_error_burst >= 0 && read_bursts_since_arm == read_error_burst) begin
          burst.resp = read_error_resp;
          burst.error_beat = $urandom_range(burst.beats - 1, 0);
          read_error_burst = -1;
        end
        read_bursts_since_arm++;
        reads.push_back(burst);
        reads_outstanding++;
        read_bursts++;
        last_traffic_cycle = cycle;
        if (reads_outstanding > max_reads_outstanding) max_reads_outstanding = reads_outstanding;
      end
      ar_was_waiting = m_axi_arvalid && !m_axi_arready;
      if (m_axi_arvalid && !m_axi_arready) ar_stall_cycles++;
      m_axi_arready <= open_gate(0, ar_ready_percent);
    end
  end

  // Read data channel
  always @(posedge aclk) begin
    if (!aresetn) begin
      m_axi_rvalid <= 1'b0;
      m_axi_rlast <= 1'b0;
      m_axi_rresp <= RESP_OKAY;
      read_error_pending <= 1'b0;
    end else begin
      bit presenting;
      presenting = m_axi_rvalid;
      if (m_axi_rvalid && m_axi_rready) begin
        presenting = 1'b0;
        if (m_axi_rresp != RESP_OKAY) note_error(reads[0].addr, m_axi_rresp, 1'b0);
        reads[0].beat++;
        if (m_axi_rlast) begin
          void'(reads.pop_front());
          reads_outstanding--;
        end
        last_traffic_cycle = cycle;
      end
      if (!presenting) begin
        m_axi_rvalid <= 1'b0;
        m_axi_rlast <= 1'b0;
        read_error_pending <= read_error_waits();
        if (reads.size() > 0 && reads[0].ready_cycle <= cycle && open_gate(1, r_valid_percent) &&
            !(read_error_waits() && !(read_error_pending && write_error_pending))) begin
          bit [127:0] data;
          pwb_tb_mem_read_beat(reads[0].addr + 16 * reads[0].beat, data);
          m_axi_rvalid <= 1'b1;
          m_axi_rdata <= data;
          m_axi_rid <= '0;
          m_axi_rlast <= reads[0].beat == reads[0].beats - 1;
          m_axi_rresp <= (reads[0].beat >= reads[0].error_beat) ? reads[0].resp : RESP_OKAY;
        end
      end
    end
  end

  // Hold the first read error beat and the first write error response until both are ready.
  // The flags are registered, so both channels see the same values and present together.
  function automatic bit read_error_waits();
    return error_same_cycle && !error_seen && reads.size() > 0 &&
        reads[0].beat >= reads[0].error_beat && reads[0].resp != RESP_OKAY &&
        reads[0].ready_cycle <= cycle;
  endfunction

  function automatic bit write_error_waits();
    return error_same_cycle && !error_seen && responses.size() > 0 &&
        responses[0].resp != RESP_OKAY && responses[0].ready_cycle <= cycle;
  endfunction

  // Give up pairing the errors when the other one never comes, so the master is not held forever
  always @(posedge aclk) begin
    if (error_same_cycle && (read_error_pending || write_error_pending)) begin
      error_wait_cycles++;
      if (error_wait_cycles > error_wait_limit) begin
        $display("[%0d] memory: the paired error never came, the waiting one goes out alone", cycle);
        error_same_cycle = 1'b0;
      end
    end else begin
      error_wait_cycles = 0;
    end
  end

  // Keep the first error; a read error beats a write error of the same cycle
  function automatic void note_error(longint unsigned addr, logic [1:0] resp, bit write);
    if (error_seen) begin
      if (error_cycle == cycle && write != error_write) begin
        error_both_same_cycle = 1'b1;
        if (!write) begin
          error_addr = addr;
          error_resp = resp;
          error_write = 1'b0;
        end
      end
      return;
    end
    error_seen = 1'b1;
    error_rules = 1'b1;
    error_cycle = cycle;
    error_addr = addr;
    error_resp = resp;
    error_write = write;
    $display("[%0d] memory: %s error response %0d for the burst at 0x%010x", cycle,
             write ? "write" : "read", resp, addr);
  endfunction

  // Write address channel
  always @(posedge aclk) begin
    if (!aresetn) begin
      m_axi_awready <= 1'b0;
      writes.delete();
      aw_was_waiting = 1'b0;
    end else begin
      if (m_axi_awvalid && !aw_was_waiting) aw_presented = cycle;
      if (m_axi_awvalid && m_axi_awready) begin
        write_burst_t burst;
        check_request("write", m_axi_awaddr, m_axi_awlen, m_axi_awid, m_axi_awsize, m_axi_awburst,
                      m_axi_awcache, m_axi_awprot);
        check(!(error_rules && aw_presented > error_cycle),
              $sformatf("write burst at 0x%010x was first presented at cycle %0d, after the error response at cycle %0d",
                        m_axi_awaddr, aw_presented, error_cycle));
        check(writes_outstanding < MAX_OUTSTANDING,
              $sformatf("write burst at 0x%010x makes %0d outstanding", m_axi_awaddr,
                        writes_outstanding + 1));
        burst.addr = m_axi_awaddr;
        burst.beats = m_axi_awlen + 1;
        burst.beat = 0;
        burst.resp = RESP_OKAY;
        if (write_error_burst >= 0 && write_bursts_since_arm == write_error_burst) begin
          burst.resp = write_error_resp;
          write_error_burst = -1;
        end
        write_bursts_since_arm++;
        writes.push_back(burst);
        writes_outstanding++;
        write_bursts++;
        last_traffic_cycle = cycle;
        if (writes_outstanding > max_writes_outstanding) max_writes_outstanding = writes_outstanding;
      end
      aw_was_waiting = m_axi_awvalid && !m_axi_awready;
      m_axi_awready <= open_gate(2, aw_ready_percent);
      apply_beats();
    end
  end

  // Write data channel
  always @(posedge aclk) begin
    if (!aresetn) begin
      m_axi_wready <= 1'b0;
      beats.delete();
      w_was_waiting = 1'b0;
    end else begin
      if (m_axi_wvalid && !w_was_waiting) w_presented = cycle;
      if (m_axi_wvalid && m_axi_wready) begin
        write_beat_t beat;
        check(!(error_rules && w_presented > error_cycle && m_axi_wstrb != '0),
              $sformatf("write beat with strobes 0x%04x was first presented at cycle %0d, after the error response at cycle %0d",
                        m_axi_wstrb, w_presented, error_cycle));
        beat.data = m_axi_wdata;
        beat.strb = m_axi_wstrb;
        beat.last = m_axi_wlast;
        beat.presented = w_presented;
        beats.push_back(beat);
        write_beats++;
        if (m_axi_wstrb == '0) zero_strobe_beats++;
        last_traffic_cycle = cycle;
      end
      w_was_waiting = m_axi_wvalid && !m_axi_wready;
      if (m_axi_wvalid && !m_axi_wready) w_stall_cycles++;
      m_axi_wready <= open_gate(3, w_ready_percent);
    end
  end

  // Match write beats to their bursts, in order
  function automatic void apply_beats();
    while (writes.size() > 0 && beats.size() > 0) begin
      write_beat_t beat;
      beat = beats.pop_front();
      pwb_tb_mem_write_beat(writes[0].addr + 16 * writes[0].beat, beat.data, beat.strb);
      check(beat.last == (writes[0].beat == writes[0].beats - 1),
            $sformatf("write beat %0d of %0d of the burst at 0x%010x has WLAST %0d",
                      writes[0].beat + 1, writes[0].beats, writes[0].addr, beat.last));
      writes[0].beat++;
      if (writes[0].beat == writes[0].beats) begin
        write_response_t response;
        response.ready_cycle = cycle + pick(write_latency_min, write_latency_max);
        response.resp = writes[0].resp;
        response.addr = writes[0].addr;
        responses.push_back(response);
        void'(writes.pop_front());
      end
    end
  endfunction

  // Write response channel
  always @(posedge aclk) begin
    if (!aresetn) begin
      m_axi_bvalid <= 1'b0;
      m_axi_bresp <= RESP_OKAY;
      responses.delete();
      writes_outstanding = 0;
      write_error_pending <= 1'b0;
    end else begin
      bit presenting;
      presenting = m_axi_bvalid;
      if (m_axi_bvalid && m_axi_bready) begin
        presenting = 1'b0;
        if (m_axi_bresp != RESP_OKAY) note_error(responses[0].addr, m_axi_bresp, 1'b1);
        void'(responses.pop_front());
        writes_outstanding--;
        last_traffic_cycle = cycle;
      end
      if (!presenting) begin
        m_axi_bvalid <= 1'b0;
        write_error_pending <= write_error_waits();
        if (responses.size() > 0 && responses[0].ready_cycle <= cycle &&
            open_gate(4, b_valid_percent) &&
            !(write_error_waits() && !(read_error_pending && write_error_pending))) begin
          m_axi_bvalid <= 1'b1;
          m_axi_bresp <= responses[0].resp;
          m_axi_bid <= '0;
        end
      end
    end
  end

  // Valid holds its payload until ready
  ar_hold :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
                   $stable({m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arid}))
  else fail("read request changed or dropped before its ready");

  aw_hold :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
                   $stable({m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awid}))
  else fail("write request changed or dropped before its ready");

  w_hold :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
                   $stable({m_axi_wdata, m_axi_wstrb, m_axi_wlast}))
  else fail("write beat changed or dropped before its ready");

endmodule
