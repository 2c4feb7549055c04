// AXI4-Lite register driver

module ill_pwb_tb_axil
  import ill_pwb_tb_pkg::*;
(
    input logic aclk,
    input logic aresetn,
    output logic [11:0] s_axil_awaddr,
    output logic [2:0] s_axil_awprot,
    output logic s_axil_awvalid,
    input logic s_axil_awready,
    output logic [31:0] s_axil_wdata,
    output logic [3:0] s_axil_wstrb,
    output logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_bvalid,
    output logic s_axil_bready,
    output logic [11:0] s_axil_araddr,
    output logic [2:0] s_axil_arprot,
    output logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic s_axil_rvalid,
    output logic s_axil_rready
);

  localparam int RESPONSE_LIMIT = 5000;

  // Random delay before each channel acts, 0 to delay_max cycles
  int delay_max = 3;

  int writes_done = 0;
  int reads_done = 0;
  bit write_busy = 1'b0;
  bit read_busy = 1'b0;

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

  function automatic int gap();
    return (delay_max <= 0) ? 0 : $urandom_range(delay_max, 0);
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge aclk);
  endtask

  // Present one write; address and data go out with their own delays
  task automatic write(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb = 4'hF,
                       input bit no_delay = 1'b0);
    int limit;
    wait (!write_busy);
    write_busy = 1'b1;
    fork
      begin
        if (!no_delay) wait_cycles(gap());
        s_axil_awaddr <= addr;
        s_axil_awprot <= 3'($urandom);
        s_axil_awvalid <= 1'b1;
        limit = 0;
        do begin
          @(posedge aclk);
          limit++;
        end while (!(s_axil_awready && s_axil_awvalid) && aresetn && limit < RESPONSE_LIMIT);
        s_axil_awvalid <= 1'b0;
      end
      begin
        int data_limit;
        if (!no_delay) wait_cycles(gap());
        s_axil_wdata <= data;
        s_axil_wstrb <= strb;
        s_axil_wvalid <= 1'b1;
        data_limit = 0;
        do begin
          @(posedge aclk);
          data_limit++;
        end while (!(s_axil_wready && s_axil_wvalid) && aresetn && data_limit < RESPONSE_LIMIT);
        s_axil_wvalid <= 1'b0;
      end
    join
    if (!no_delay) wait_cycles(gap());
    s_axil_bready <= 1'b1;
    limit = 0;
    do begin
      @(posedge aclk);
      limit++;
    end while (!(s_axil_bvalid && s_axil_bready) && aresetn && limit < RESPONSE_LIMIT);
    s_axil_bready <= 1'b0;
    if (aresetn) begin
      check(limit < RESPONSE_LIMIT, $sformatf("register write to 0x%03x got no response", addr));
      check(s_axil_bresp == RESP_OKAY,
            $sformatf("register write to 0x%03x answered %0d", addr, s_axil_bresp));
    end
    writes_done++;
    write_busy = 1'b0;
  endtask

  task automatic read(input bit [11:0] addr, output bit [31:0] data, input bit no_delay = 1'b0);
    int limit;
    wait (!read_busy);
    read_busy = 1'b1;
    if (!no_delay) wait_cycles(gap());
    s_axil_araddr <= addr;
    s_axil_arprot <= 3'($urandom);
    s_axil_arvalid <= 1'b1;
    limit = 0;
    do begin
      @(posedge aclk);
      limit++;
    end while (!(s_axil_arready && s_axil_arvalid) && aresetn && limit < RESPONSE_LIMIT);
    s_axil_arvalid <= 1'b0;
    if (!no_delay) wait_cycles(gap());
    s_axil_rready <= 1'b1;
    limit = 0;
    do begin
      @(posedge aclk);
      limit++;
    end while (!(s_axil_rvalid && s_axil_rready) && aresetn && limit < RESPONSE_LIMIT);
    s_axil_rready <= 1'b0;
    data = s_axil_rdata;
    if (aresetn) begin
      check(limit < RESPONSE_LIMIT, $sformatf("register read of 0x%03x got no response", addr));
      check(s_axil_rresp == RESP_OKAY,
            $sformatf("register read of 0x%03x answered %0d", addr, s_axil_rresp));
    end
    reads_done++;
    read_busy = 1'b0;
  endtask

  // Responses hold until taken
  b_hold :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else fail("register write response dropped or changed before its ready");

  r_hold :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid &&
                   $stable({s_axil_rdata, s_axil_rresp}))
  else fail("register read data dropped or changed before its ready");

endmodule
