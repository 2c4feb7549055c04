// Gate-level checks of the engine

// Control outputs known after reset
module ill_gate_known_check (
    input logic aclk,
    input logic aresetn,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic m_axi_arvalid,
    input logic m_axi_rready,
    input logic m_axi_awvalid,
    input logic m_axi_wvalid,
    input logic m_axi_bready,
    input logic irq
);

  localparam int CONTROLS = 11;
  localparam string CONTROL_NAMES =
      "awready wready bvalid arready rvalid arvalid rready awvalid wvalid bready irq";

  logic [CONTROLS-1:0] controls;
  longint checked_cycles = 0;
  longint unknown_cycles = 0;
  int unknown_at_start = -1;

  assign controls = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_arvalid,
    m_axi_rready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    irq
  };

  // Record the start state
  initial begin
    #1;
    unknown_at_start = 0;
    foreach (controls[index]) begin
      if ($isunknown(controls[index])) unknown_at_start++;
    end
    $display("gate: %0d of %0d control outputs unknown at start", unknown_at_start, CONTROLS);
  end

  // Check every edge once reset is released
  always @(posedge aclk) begin
    if (aresetn === 1'b1) begin
      checked_cycles <= checked_cycles + 1;
      if ($isunknown(controls)) begin
        unknown_cycles <= unknown_cycles + 1;
        $error("gate: control output unknown after reset (%s = %b)", CONTROL_NAMES, controls);
      end
    end
  end

  final begin
    if (checked_cycles == 0) begin
      $error("gate: reset was never released, so no control output was checked");
    end else if (unknown_cycles != 0) begin
      $error("gate: control outputs unknown on %0d of %0d cycles after reset", unknown_cycles,
             checked_cycles);
    end else begin
      $display("gate: control outputs known on all %0d cycles after reset", checked_cycles);
    end
  end

endmodule

// Stand-in for the peak checker
// The peak tests read a counter and two strobes of the RTL checker by name,
// and that checker cannot be bound into a netlist. This one keeps the names so
// the test package elaborates, and its count and strobes stay zero.
module ill_gate_peak_stub;
  longint unsigned exact_pairs = 0;
  logic group_accept = 1'b0;
  logic peak_pop = 1'b0;
endmodule

// Bind by instance path
// Both checks are bound to the instances that the tests read, not to module
// names, because a netlist may rename a kept module or give it a suffix.
bind tb.u_dut.u_top.u_peak ill_gate_peak_stub u_peak_checker ();
bind tb.u_dut ill_gate_known_check u_known_check (.*);
