// Pyramid filter sample unpack

`include "ill_ste_defs.vh"

module ill_ste_pyramid_unpack #(
    parameter BMODE = 0
) (
    input wire clk,
    input wire aresetn,
    input wire flush,
    input wire s_sample_valid,
    output wire s_sample_ready,
    input wire [`ILL_AXI_DATA_W-1:0] s_sample_data,
    input wire s_sample_last,
    output wire m_chunk_valid,
    input wire m_chunk_ready,
    output wire [`ILL_BEAT_SAMPLES*`ILL_SAMPLE_W-1:0] m_chunk_data,
    output wire m_chunk_last,
    input wire chunk_line_done
);

  // Widths
  localparam DATA_W = `ILL_AXI_DATA_W;
  localparam ENTRY_W = DATA_W + 1;
  localparam SAMPLE_W = `ILL_SAMPLE_W;
  localparam LANES = `ILL_BEAT_SAMPLES;
  localparam BYTE_W = 8;
  localparam BUFFER_DEPTH = 2;
  localparam COUNT_W = $clog2(BUFFER_DEPTH + 1);

  wire buffer_ready;
  wire head_valid;
  wire head_pop;
  wire [ENTRY_W-1:0] head_entry;
  wire [COUNT_W-1:0] buffer_count;

  wire [DATA_W-1:0] head_data = head_entry[DATA_W-1:0];
  wire head_last = head_entry[DATA_W];
  wire take = head_valid && m_chunk_ready;

  // Buffer the incoming beats
  ill_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(BUFFER_DEPTH)
  ) u_buffer (
      .clk(clk),
      .aresetn(aresetn),
      .flush(flush),
      .s_valid(s_sample_valid),
      .s_ready(buffer_ready),
      .s_data({s_sample_last, s_sample_data}),
      .m_valid(head_valid),
      .m_ready(head_pop),
      .m_data(head_entry),
      .count(buffer_count)
  );

  generate
    if (BMODE) begin : g_bmode
      reg upper_reg;
      wire [LANES*BYTE_W-1:0] bytes = upper_reg ? head_data[DATA_W-1:DATA_W/2] : head_data[DATA_W/2-1:0];
      genvar lane;

      // Step to the upper half, or drop it after a line's final chunk
      always @(posedge clk) begin
        if (!aresetn || flush) begin
          upper_reg <= 1'b0;
        end else if (take) begin
          upper_reg <= !upper_reg && !chunk_line_done;
        end
      end

      assign head_pop = take && (upper_reg || chunk_line_done);

      // Widen the envelope bytes for the mean stage
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        assign m_chunk_data[lane*SAMPLE_W+:SAMPLE_W] = {
          {(SAMPLE_W - BYTE_W) {1'b0}}, bytes[lane*BYTE_W+:BYTE_W]
        };
      end

    end else begin : g_rf
      assign head_pop = take;
      assign m_chunk_data = head_data;

      // A line's final beat in the rf build is always whole chunks.
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_inputs = chunk_line_done;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // The buffer's occupancy is not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [COUNT_W-1:0] unused_count = buffer_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s_sample_ready = buffer_ready && aresetn;
  assign m_chunk_valid  = head_valid;
  assign m_chunk_last   = head_last;

endmodule
