// Beamformer DMA write data

`include "ill_pwb_defs.vh"

module ill_pwb_dma_w (
    input wire aclk,
    input wire aresetn,
    input wire job_flush,
    input wire error_stop,
    input wire s_order_valid,
    output wire s_order_ready,
    input wire s_order_lane,
    input wire [$clog2(`ILL_AXI_MAX_BEATS)-1:0] s_order_len,
    input wire [`ILL_PWB_LANES-1:0] s_beat_valid,
    output wire [`ILL_PWB_LANES-1:0] s_beat_ready,
    input wire [`ILL_PWB_LANES*`ILL_AXI_DATA_W-1:0] s_beat_data,
    input wire [`ILL_PWB_LANES*`ILL_AXI_STRB_W-1:0] s_beat_strb,
    output wire [`ILL_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`ILL_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input wire m_axi_wready
);

  // Widths
  localparam DATA_W = `ILL_AXI_DATA_W;
  localparam STRB_W = `ILL_AXI_STRB_W;
  localparam BURST_W = $clog2(`ILL_AXI_MAX_BEATS);

  reg [BURST_W-1:0] beat_reg;
  reg wvalid_reg;
  reg [DATA_W-1:0] wdata_reg;
  reg [STRB_W-1:0] wstrb_reg;
  reg wlast_reg;

  // Take beats of the oldest burst from its lane. After an error the owed
  // beats go out at once with no strobes, so they never wait for pixels.
  wire lane_valid = s_beat_valid[s_order_lane];
  wire w_free = !wvalid_reg || m_axi_wready;
  wire load = s_order_valid && w_free && (lane_valid || error_stop);
  wire burst_end = (beat_reg == s_order_len);
  wire [DATA_W-1:0] lane_data = s_beat_data[DATA_W*s_order_lane+:DATA_W];
  wire [STRB_W-1:0] lane_strb = s_beat_strb[STRB_W*s_order_lane+:STRB_W];

  // Count beats of the burst
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      beat_reg <= {BURST_W{1'b0}};
    end else if (load) begin
      beat_reg <= burst_end ? {BURST_W{1'b0}} : beat_reg + 1'b1;
    end
  end

  // Present the beat
  always @(posedge aclk) begin
    if (!aresetn || job_flush) begin
      wvalid_reg <= 1'b0;
    end else if (load) begin
      wvalid_reg <= 1'b1;
    end else if (m_axi_wready) begin
      wvalid_reg <= 1'b0;
    end
  end

  always @(posedge aclk) begin
    if (load) begin
      wdata_reg <= lane_data;
      wstrb_reg <= error_stop ? {STRB_W{1'b0}} : lane_strb;
      wlast_reg <= burst_end;
    end
  end

  // Outputs
  assign s_order_ready = load && burst_end;
  assign s_beat_ready  = {load && s_order_lane, load && !s_order_lane};
  assign m_axi_wdata   = wdata_reg;
  assign m_axi_wstrb   = wstrb_reg;
  assign m_axi_wlast   = wlast_reg;
  assign m_axi_wvalid  = wvalid_reg && aresetn;

endmodule
