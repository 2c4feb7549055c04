// AXI4-Lite register driver

interface ill_tb_axil (
    input logic aclk,
    input logic aresetn
);

  // Register bus, master side
  logic [11:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [11:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;

  // Traffic shape, set by the tests
  int gap_max = 3;
  int ready_percent = 70;
  int channel_skew_max = 2;
  int response_timeout = 20000;

  int protocol_errors = 0;
  int writes = 0;
  int reads = 0;
  int dropped = 0;

  bit write_busy = 1'b0;
  bit read_busy = 1'b0;
  bit write_waiting_response = 1'b0;
  bit read_waiting_response = 1'b0;

  bit write_expected = 1'b0;
  bit read_expected = 1'b0;
  logic bvalid_waiting = 1'b0;
  logic [1:0] bresp_held;
  logic rvalid_waiting = 1'b0;
  logic [33:0] rpayload_held;

  initial begin
    s_axil_awaddr = '0;
    s_axil_awprot = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_araddr = '0;
    s_axil_arprot = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b0;
  end

  task automatic protocol_error(input string message);
    protocol_errors++;
    $error("axil: %s", message);
  endtask

  // Write one register. ok is clear when a reset ended the transfer.
  task automatic write_strobed(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                               input bit no_gap, output logic [1:0] resp, output bit ok);
    int aw_delay;
    int w_delay;
    int step;
    int waited;
    bit aw_done;
    bit w_done;

    ok = 1'b0;
    resp = 2'bxx;
    while (write_busy) @(posedge aclk);
    write_busy = 1'b1;

    // Leave a random gap; a transfer with no gap may start as reset ends
    if (!no_gap) begin
      repeat ($urandom_range(0, gap_max)) @(posedge aclk);
    end
    if (!no_gap && !aresetn) begin
      dropped++;
      write_busy = 1'b0;
      return;
    end

    // Offer address and data, one possibly ahead of the other
    aw_delay = no_gap ? 0 : $urandom_range(0, channel_skew_max);
    w_delay = no_gap ? 0 : $urandom_range(0, channel_skew_max);
    s_axil_awaddr <= addr;
    s_axil_awprot <= 3'($urandom);
    s_axil_wdata <= data;
    s_axil_wstrb <= strb;
    aw_done = 1'b0;
    w_done = 1'b0;
    step = 0;
    while (!(aw_done && w_done)) begin
      if (!aw_done && step >= aw_delay) s_axil_awvalid <= 1'b1;
      if (!w_done && step >= w_delay) s_axil_wvalid <= 1'b1;
      @(posedge aclk);
      step++;
      if (!aresetn) begin
        drop_write();
        return;
      end
      if (s_axil_awvalid && s_axil_awready) begin
        aw_done = 1'b1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_done = 1'b1;
        s_axil_wvalid <= 1'b0;
      end
      if (step > response_timeout) begin
        protocol_error($sformatf("write of 0x%03h not accepted in %0d cycles", addr, response_timeout));
        drop_write();
        return;
      end
    end

    // Take the response with random ready
    write_waiting_response = 1'b1;
    waited = 0;
    forever begin
      s_axil_bready <= ($urandom_range(0, 99) < ready_percent);
      @(posedge aclk);
      if (!aresetn) begin
        drop_write();
        return;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        resp = s_axil_bresp;
        break;
      end
      waited++;
      if (waited > response_timeout) begin
        protocol_error($sformatf("no write response for 0x%03h in %0d cycles", addr, response_timeout));
        drop_write();
        return;
      end
    end
    s_axil_bready <= 1'b0;
    write_waiting_response = 1'b0;
    if (resp !== 2'b00) begin
      protocol_error($sformatf("write of 0x%03h answered %b", addr, resp));
    end
    writes++;
    ok = 1'b1;
    write_busy = 1'b0;
  endtask

  task automatic drop_write();
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid <= 1'b0;
    s_axil_bready <= 1'b0;
    write_waiting_response = 1'b0;
    dropped++;
    write_busy = 1'b0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, output bit ok);
    logic [1:0] resp;
    write_strobed(addr, data, 4'hF, 1'b0, resp, ok);
  endtask

  // Read one register. ok is clear when a reset ended the transfer.
  task automatic read_now(input logic [11:0] addr, input bit no_gap, output logic [31:0] data,
                          output bit ok);
    int waited;
    logic [1:0] resp;

    ok = 1'b0;
    data = 'x;
    while (read_busy) @(posedge aclk);
    read_busy = 1'b1;

    // Leave a random gap; a transfer with no gap may start as reset ends
    if (!no_gap) begin
      repeat ($urandom_range(0, gap_max)) @(posedge aclk);
    end
    if (!no_gap && !aresetn) begin
      dropped++;
      read_busy = 1'b0;
      return;
    end

    // Offer the address
    s_axil_araddr <= addr;
    s_axil_arprot <= 3'($urandom);
    s_axil_arvalid <= 1'b1;
    waited = 0;
    forever begin
      @(posedge aclk);
      if (!aresetn) begin
        drop_read();
        return;
      end
      if (s_axil_arvalid && s_axil_arready) break;
      waited++;
      if (waited > response_timeout) begin
        protocol_error($sformatf("read of 0x%03h not accepted in %0d cycles", addr, response_timeout));
        drop_read();
        return;
      end
    end
    s_axil_arvalid <= 1'b0;

    // Take the data with random ready
    read_waiting_response = 1'b1;
    waited = 0;
    forever begin
      s_axil_rready <= ($urandom_range(0, 99) < ready_percent);
      @(posedge aclk);
      if (!aresetn) begin
        drop_read();
        return;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        data = s_axil_rdata;
        resp = s_axil_rresp;
        break;
      end
      waited++;
      if (waited > response_timeout) begin
        protocol_error($sformatf("no read data for 0x%03h in %0d cycles", addr, response_timeout));
        drop_read();
        return;
      end
    end
    s_axil_rready <= 1'b0;
    read_waiting_response = 1'b0;
    if (resp !== 2'b00) begin
      protocol_error($sformatf("read of 0x%03h answered %b", addr, resp));
    end
    reads++;
    ok = 1'b1;
    read_busy = 1'b0;
  endtask

  task automatic drop_read();
    s_axil_arvalid <= 1'b0;
    s_axil_rready <= 1'b0;
    read_waiting_response = 1'b0;
    dropped++;
    read_busy = 1'b0;
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output bit ok);
    read_now(addr, 1'b0, data, ok);
  endtask

  // Scripted channel driving, used by tests that place each handshake themselves
  longint clock = 0;
  int scripted_writes = 0;
  int scripted_reads = 0;
  bit check_one_at_a_time = 1'b0;
  bit log_accepts = 1'b0;
  longint accept_log[$];
  logic [11:0] accept_addr_log[$];
  int aw_count = 0;
  int w_count = 0;
  int b_count = 0;
  int ar_count = 0;
  int r_count = 0;
  longint bvalid_rise = -1;
  longint rvalid_rise = -1;
  bit bvalid_open = 1'b0;
  bit rvalid_open = 1'b0;
  bit aw_early = 1'b0;
  bit w_early = 1'b0;
  logic [11:0] aw_early_addr;

  always @(posedge aclk) clock <= clock + 1;

  // Offer a write's address and data, each after its own delay, and return once both are taken
  task automatic write_offer(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                             input int aw_delay, input int w_delay, output longint accepted);
    int step;
    bit aw_done;
    bit w_done;
    accepted = -1;
    aw_done = 1'b0;
    w_done = 1'b0;
    step = 0;
    s_axil_awaddr <= addr;
    s_axil_awprot <= 3'($urandom);
    s_axil_wdata <= data;
    s_axil_wstrb <= strb;
    while (!(aw_done && w_done)) begin
      if (!aw_done && step >= aw_delay) s_axil_awvalid <= 1'b1;
      if (!w_done && step >= w_delay) s_axil_wvalid <= 1'b1;
      @(posedge aclk);
      step++;
      if (!aresetn) begin
        s_axil_awvalid <= 1'b0;
        s_axil_wvalid <= 1'b0;
        dropped++;
        return;
      end
      if (s_axil_awvalid && s_axil_awready) begin
        aw_done = 1'b1;
        s_axil_awvalid <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_done = 1'b1;
        s_axil_wvalid <= 1'b0;
      end
      if (step > response_timeout) begin
        protocol_error($sformatf("scripted write of 0x%03h not taken in %0d cycles", addr, response_timeout));
        s_axil_awvalid <= 1'b0;
        s_axil_wvalid <= 1'b0;
        return;
      end
    end
    accepted = clock;
    scripted_writes++;
    write_waiting_response = 1'b1;
  endtask

  // Take one write response, holding bready low for hold cycles of bvalid
  task automatic write_answer(input int hold, output logic [1:0] resp, output longint taken);
    int held;
    int waited;
    resp = 2'bxx;
    taken = -1;
    held = 0;
    waited = 0;
    s_axil_bready <= (hold == 0);
    forever begin
      @(posedge aclk);
      if (!aresetn) begin
        s_axil_bready <= 1'b0;
        dropped++;
        return;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        resp = s_axil_bresp;
        taken = clock;
        break;
      end
      if (s_axil_bvalid) begin
        held++;
        if (held >= hold) s_axil_bready <= 1'b1;
      end
      waited++;
      if (waited > response_timeout + hold) begin
        protocol_error($sformatf("no scripted write response in %0d cycles", waited));
        s_axil_bready <= 1'b0;
        return;
      end
    end
    s_axil_bready <= 1'b0;
    scripted_writes--;
    if (scripted_writes <= 0) write_waiting_response = 1'b0;
    writes++;
    if (resp !== 2'b00) protocol_error($sformatf("scripted write answered %b", resp));
  endtask

  // Offer a read address after a delay, and return once it is taken
  task automatic read_offer(input logic [11:0] addr, input int delay, output longint accepted);
    int waited;
    accepted = -1;
    repeat (delay) @(posedge aclk);
    s_axil_araddr <= addr;
    s_axil_arprot <= 3'($urandom);
    s_axil_arvalid <= 1'b1;
    waited = 0;
    forever begin
      @(posedge aclk);
      if (!aresetn) begin
        s_axil_arvalid <= 1'b0;
        dropped++;
        return;
      end
      if (s_axil_arvalid && s_axil_arready) break;
      waited++;
      if (waited > response_timeout) begin
        protocol_error($sformatf("scripted read of 0x%03h not taken in %0d cycles", addr, response_timeout));
        s_axil_arvalid <= 1'b0;
        return;
      end
    end
    s_axil_arvalid <= 1'b0;
    accepted = clock;
    scripted_reads++;
    read_waiting_response = 1'b1;
  endtask

  // Take one read, holding rready low for hold cycles of rvalid
  task automatic read_answer(input int hold, output logic [31:0] data, output logic [1:0] resp, output longint taken);
    int held;
    int waited;
    data = 'x;
    resp = 2'bxx;
    taken = -1;
    held = 0;
    waited = 0;
    s_axil_rready <= (hold == 0);
    forever begin
      @(posedge aclk);
      if (!aresetn) begin
        s_axil_rready <= 1'b0;
        dropped++;
        return;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        data = s_axil_rdata;
        resp = s_axil_rresp;
        taken = clock;
        break;
      end
      if (s_axil_rvalid) begin
        held++;
        if (held >= hold) s_axil_rready <= 1'b1;
      end
      waited++;
      if (waited > response_timeout + hold) begin
        protocol_error($sformatf("no scripted read data in %0d cycles", waited));
        s_axil_rready <= 1'b0;
        return;
      end
    end
    s_axil_rready <= 1'b0;
    scripted_reads--;
    if (scripted_reads <= 0) read_waiting_response = 1'b0;
    reads++;
    if (resp !== 2'b00) protocol_error($sformatf("scripted read answered %b", resp));
  endtask

  // Count handshakes, log write acceptances and check one transfer at a time when asked
  always @(posedge aclk) begin
    if (!aresetn) begin
      aw_count <= 0;
      w_count <= 0;
      b_count <= 0;
      ar_count <= 0;
      r_count <= 0;
      aw_early <= 1'b0;
      w_early <= 1'b0;
      bvalid_open <= 1'b0;
      rvalid_open <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        if (check_one_at_a_time && (aw_count != b_count + int'(s_axil_bvalid && s_axil_bready))) begin
          protocol_error($sformatf("write address 0x%03h taken with %0d earlier write(s) unanswered", s_axil_awaddr,
                                   aw_count - b_count));
        end
        aw_count <= aw_count + 1;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        if (check_one_at_a_time && (w_count != b_count + int'(s_axil_bvalid && s_axil_bready))) begin
          protocol_error($sformatf("write data taken with %0d earlier write(s) unanswered", w_count - b_count));
        end
        w_count <= w_count + 1;
      end
      if (s_axil_bvalid && s_axil_bready) b_count <= b_count + 1;
      if (s_axil_arvalid && s_axil_arready) begin
        if (check_one_at_a_time && (ar_count != r_count + int'(s_axil_rvalid && s_axil_rready))) begin
          protocol_error($sformatf("read address 0x%03h taken with %0d earlier read(s) unanswered", s_axil_araddr,
                                   ar_count - r_count));
        end
        ar_count <= ar_count + 1;
      end
      if (s_axil_rvalid && s_axil_rready) r_count <= r_count + 1;
      if (s_axil_bvalid && !bvalid_open) bvalid_rise <= clock;
      bvalid_open <= s_axil_bvalid && !s_axil_bready;
      if (s_axil_rvalid && !rvalid_open) rvalid_rise <= clock;
      rvalid_open <= s_axil_rvalid && !s_axil_rready;

      // A write is accepted at the edge that takes the later of its address and data
      begin
        bit aw_now;
        bit w_now;
        aw_now = s_axil_awvalid && s_axil_awready;
        w_now = s_axil_wvalid && s_axil_wready;
        if ((aw_now || aw_early) && (w_now || w_early)) begin
          if (log_accepts) begin
            accept_log.push_back(clock);
            accept_addr_log.push_back(aw_early ? aw_early_addr : s_axil_awaddr);
          end
          aw_early <= 1'b0;
          w_early <= 1'b0;
        end else begin
          if (aw_now) begin
            aw_early <= 1'b1;
            aw_early_addr <= s_axil_awaddr;
          end
          if (w_now) w_early <= 1'b1;
        end
      end
    end
  end

  // Check the slave's side of every handshake
  always @(posedge aclk) begin
    if (!aresetn) begin
      bvalid_waiting <= 1'b0;
      rvalid_waiting <= 1'b0;
    end else begin
      if ($isunknown({s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid})) begin
        protocol_error("ready or valid output unknown");
      end
      if (bvalid_waiting && !s_axil_bvalid) protocol_error("bvalid dropped before bready");
      if (bvalid_waiting && s_axil_bvalid && (s_axil_bresp !== bresp_held)) begin
        protocol_error("bresp changed while waiting");
      end
      if (rvalid_waiting && !s_axil_rvalid) protocol_error("rvalid dropped before rready");
      if (rvalid_waiting && s_axil_rvalid && ({s_axil_rresp, s_axil_rdata} !== rpayload_held)) begin
        protocol_error("read data changed while waiting");
      end
      if (s_axil_bvalid && !write_expected) protocol_error("write response before the write was taken");
      if (s_axil_rvalid && !read_expected) protocol_error("read data before the read was taken");
      bvalid_waiting <= s_axil_bvalid && !s_axil_bready;
      bresp_held <= s_axil_bresp;
      rvalid_waiting <= s_axil_rvalid && !s_axil_rready;
      rpayload_held <= {s_axil_rresp, s_axil_rdata};
    end
  end

  // Sample the driver state away from the active edge, so the checks above see the last cycle's
  always @(negedge aclk) begin
    write_expected <= write_waiting_response;
    read_expected <= read_waiting_response;
  end

  // Check the slave's outputs are low in reset
  always @(negedge aclk) begin
    if (aresetn === 1'b0) begin
      if ({s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid} !== 5'b0) begin
        protocol_error("slave ready or valid not low in reset");
      end
    end
  end

endinterface
