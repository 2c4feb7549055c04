// Beamformer top-level checker

`include "ill_pwb_defs.vh"

module ill_pwb_top_checker (
    input logic aclk,
    input logic aresetn,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic [`ILL_AXI_ID_W-1:0] m_axi_arid,
    input logic [`ILL_ADDR_W-1:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic [2:0] m_axi_arsize,
    input logic [1:0] m_axi_arburst,
    input logic [3:0] m_axi_arcache,
    input logic [2:0] m_axi_arprot,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic [`ILL_AXI_ID_W-1:0] m_axi_awid,
    input logic [`ILL_ADDR_W-1:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic [2:0] m_axi_awsize,
    input logic [1:0] m_axi_awburst,
    input logic [3:0] m_axi_awcache,
    input logic [2:0] m_axi_awprot,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [`ILL_AXI_DATA_W-1:0] m_axi_wdata,
    input logic [`ILL_AXI_STRB_W-1:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic irq,
    input logic job_start,
    input logic job_done
);

  localparam int MAX_BEATS = `ILL_AXI_MAX_BEATS;
  localparam int MAX_READS = `ILL_AXI_MAX_READS;
  localparam int MAX_WRITES = `ILL_AXI_MAX_WRITES;
  localparam int BOUNDARY_BITS = `ILL_AXI_BOUNDARY_BITS;
  localparam int BEAT_BYTES = `ILL_AXI_STRB_W;
  localparam logic [`ILL_AXI_ID_W-1:0] MASTER_ID = '0;
  localparam int REQUEST_W = `ILL_AXI_ID_W + `ILL_ADDR_W + 8 + 3 + 2 + 4 + 3;

  int reads_open_reg;
  int writes_open_reg;
  logic job_running_reg;
  logic error_held_reg;
  logic read_request_old_reg;
  logic write_request_old_reg;
  logic write_beat_old_reg;

  wire read_accept = m_axi_arvalid && m_axi_arready;
  wire write_accept = m_axi_awvalid && m_axi_awready;
  wire beat_accept = m_axi_wvalid && m_axi_wready;
  wire read_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  wire write_end = m_axi_bvalid && m_axi_bready;
  wire read_error = m_axi_rvalid && m_axi_rready && (m_axi_rresp != `ILL_AXI_RESP_OKAY);
  wire write_error = m_axi_bvalid && m_axi_bready && (m_axi_bresp != `ILL_AXI_RESP_OKAY);
  wire first_error = (read_error || write_error) && !error_held_reg;
  wire [BOUNDARY_BITS:0] read_end_offset = {1'b0, m_axi_araddr[BOUNDARY_BITS-1:0]} +
      ({{(BOUNDARY_BITS - 7) {1'b0}}, m_axi_arlen} + 1'b1) * BEAT_BYTES[BOUNDARY_BITS:0];
  wire [BOUNDARY_BITS:0] write_end_offset = {1'b0, m_axi_awaddr[BOUNDARY_BITS-1:0]} +
      ({{(BOUNDARY_BITS - 7) {1'b0}}, m_axi_awlen} + 1'b1) * BEAT_BYTES[BOUNDARY_BITS:0];

  // Count open bursts
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      reads_open_reg  <= 0;
      writes_open_reg <= 0;
    end else begin
      reads_open_reg  <= reads_open_reg + int'(read_accept) - int'(read_end);
      writes_open_reg <= writes_open_reg + int'(write_accept) - int'(write_end);
    end
  end

  // Track the running job and its first error
  always_ff @(posedge aclk) begin
    if (!aresetn) begin
      job_running_reg <= 1'b0;
      error_held_reg <= 1'b0;
      read_request_old_reg <= 1'b0;
      write_request_old_reg <= 1'b0;
      write_beat_old_reg <= 1'b0;
    end else begin
      if (job_start) begin
        job_running_reg <= 1'b1;
      end else if (job_done) begin
        job_running_reg <= 1'b0;
      end
      if (first_error) begin
        error_held_reg <= 1'b1;
      end else if (job_done) begin
        error_held_reg <= 1'b0;
      end
      if (first_error) begin
        read_request_old_reg  <= m_axi_arvalid && !m_axi_arready;
        write_request_old_reg <= m_axi_awvalid && !m_axi_awready;
        write_beat_old_reg    <= m_axi_wvalid && !m_axi_wready;
      end else begin
        if (read_accept) begin
          read_request_old_reg <= 1'b0;
        end
        if (write_accept) begin
          write_request_old_reg <= 1'b0;
        end
        if (beat_accept) begin
          write_beat_old_reg <= 1'b0;
        end
      end
    end
  end

  // Reset, with the request valids in their handshake checkers
  quiet_in_reset :
  assert property (@(posedge aclk)
      !aresetn |-> !(s_axil_awready || s_axil_wready || s_axil_bvalid || s_axil_arready ||
                     s_axil_rvalid || m_axi_rready || m_axi_bready || irq))
  else $error("%m: valid, ready or irq output high in reset");

  // Requests hold until taken
  ill_handshake_checker #(
      .DATA_W(REQUEST_W),
      .VALID_RESET_LOW(1'b1)
  ) u_ar_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(1'b0),
      .valid(m_axi_arvalid),
      .ready(m_axi_arready),
      .data({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot})
  );

  ill_handshake_checker #(
      .DATA_W(REQUEST_W),
      .VALID_RESET_LOW(1'b1)
  ) u_aw_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(1'b0),
      .valid(m_axi_awvalid),
      .ready(m_axi_awready),
      .data({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot})
  );

  ill_handshake_checker #(
      .DATA_W(`ILL_AXI_DATA_W + `ILL_AXI_STRB_W + 1),
      .VALID_RESET_LOW(1'b1)
  ) u_w_handshake (
      .aclk(aclk),
      .aresetn(aresetn),
      .flush(1'b0),
      .valid(m_axi_wvalid),
      .ready(m_axi_wready),
      .data({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  );

  // Burst form
  read_burst_form :
  assert property (@(posedge aclk) disable iff (!aresetn)
      m_axi_arvalid |-> ((m_axi_arid == MASTER_ID) && (m_axi_arsize == `ILL_AXI_SIZE_16B) &&
                         (m_axi_arburst == `ILL_AXI_BURST_INCR) && (m_axi_arcache == `ILL_AXI_CACHE_NORMAL) &&
                         (m_axi_arprot == 3'd0) && (int'(m_axi_arlen) < MAX_BEATS) &&
                         (m_axi_araddr[3:0] == 4'd0) && (read_end_offset <= (1 << BOUNDARY_BITS))))
  else
    $error(
        "%m: read burst at %h, length %0d, out of form",
        $sampled(
            m_axi_araddr
        ),
        $sampled(
            m_axi_arlen
        )
    );

  write_burst_form :
  assert property (@(posedge aclk) disable iff (!aresetn)
      m_axi_awvalid |-> ((m_axi_awid == MASTER_ID) && (m_axi_awsize == `ILL_AXI_SIZE_16B) &&
                         (m_axi_awburst == `ILL_AXI_BURST_INCR) && (m_axi_awcache == `ILL_AXI_CACHE_NORMAL) &&
                         (m_axi_awprot == 3'd0) && (int'(m_axi_awlen) < MAX_BEATS) &&
                         (m_axi_awaddr[3:0] == 4'd0) && (write_end_offset <= (1 << BOUNDARY_BITS))))
  else
    $error(
        "%m: write burst at %h, length %0d, out of form",
        $sampled(
            m_axi_awaddr
        ),
        $sampled(
            m_axi_awlen
        )
    );

  bursts_outstanding :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (reads_open_reg >= 0) && (reads_open_reg <= MAX_READS) && (writes_open_reg >= 0) &&
      (writes_open_reg <= MAX_WRITES))
  else
    $error(
        "%m: %0d reads and %0d writes outstanding",
        $sampled(
            reads_open_reg
        ),
        $sampled(
            writes_open_reg
        )
    );

  // Memory traffic belongs to a running job
  no_request_between_jobs :
  assert property (@(posedge aclk) disable iff (!aresetn)
      !job_running_reg |-> !(m_axi_arvalid || m_axi_awvalid || m_axi_wvalid))
  else $error("%m: memory request with no job running");

  quiet_at_completion :
  assert property (@(posedge aclk) disable iff (!aresetn)
      job_done |-> ((reads_open_reg - int'(read_end) == 0) && (writes_open_reg - int'(write_end) == 0)))
  else $error("%m: job completed with bursts outstanding");

  // After an error only the requests already presented go out, and every
  // owed write beat carries no strobe
  no_burst_after_error :
  assert property (@(posedge aclk) disable iff (!aresetn)
      error_held_reg |-> ((!m_axi_arvalid || read_request_old_reg) && (!m_axi_awvalid || write_request_old_reg)))
  else $error("%m: new burst issued after an error response");

  no_strobe_after_error :
  assert property (@(posedge aclk) disable iff (!aresetn)
      (error_held_reg && m_axi_wvalid && !write_beat_old_reg) |-> (m_axi_wstrb == '0))
  else $error("%m: write beat with strobes after an error response");

endmodule
