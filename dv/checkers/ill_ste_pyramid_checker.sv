// Pyramid filter checker

`include "ill_ste_defs.vh"

module ill_ste_pyramid_checker #(
    parameter int BMODE = 0
) (
    input logic aclk,
    input logic aresetn,
    input logic job_flush,
    input logic s_fill_desc_valid,
    input logic s_fill_desc_ready,
    input logic [`ILL_FILL_W-1:0] s_fill_desc_data,
    input logic s_sample_valid,
    input logic s_sample_ready,
    input logic [`ILL_AXI_DATA_W-1:0] s_sample_data,
    input logic s_sample_last,
    input logic m_tile_wr_valid,
    input logic m_tile_wr_search,
    input logic [`ILL_SEARCH_ADDR_W-1:0] m_tile_wr_addr,
    input logic fill_done,
    input logic chunk_valid,
    input logic chunk_ready,
    input logic chunk_last,
    input logic chunk_line_done,
    input logic [2:0] stage_valid,
    input logic [2:0] stage_last,
    input logic writer_valid,
    input logic writer_last,
    input logic writer_fill_queued,
    input logic [`ILL_PITCH_W:0] writer_vector,
    input logic [`ILL_PITCH_W-1:0] writer_pitch
);

  localparam int STAGES = 3;
  localparam int WORD_SAMPLES = `ILL_WORD_SAMPLES;
  localparam int HB_REACH = `ILL_HB_TAPS - 2;

  // Fields of the offered descriptor
  int   dlog;
  int   lines;
  int   pitch;
  int   line_length;
  int   decimation;
  logic desc_take;
  logic chunk_take;

  assign dlog = int'(s_fill_desc_data[`ILL_FILL_DLOG]);
  assign lines = int'(s_fill_desc_data[`ILL_FILL_LINES]);
  assign pitch = int'(s_fill_desc_data[`ILL_FILL_PITCH]);
  assign line_length = int'(s_fill_desc_data[`ILL_FILL_ZEROS_BEFORE])
      + int'(s_fill_desc_data[`ILL_FILL_MEM_SAMPLES]) + int'(s_fill_desc_data[`ILL_FILL_ZEROS_AFTER]);
  assign decimation = 1 << dlog;
  assign desc_take = s_fill_desc_valid && s_fill_desc_ready;
  assign chunk_take = chunk_valid && chunk_ready;

  // Outputs are low throughout reset
  reset_quiet :
  assert property (@(posedge aclk) !aresetn |-> !m_tile_wr_valid && !fill_done && !s_fill_desc_ready && !s_sample_ready)
  else $error("%m: output active in reset");

  default clocking @(posedge aclk);
  endclocking

  default disable iff (!aresetn);

  // Inputs hold while waiting
  desc_held :
  assert property (s_fill_desc_valid && !s_fill_desc_ready && !job_flush |=> s_fill_desc_valid && $stable(
      s_fill_desc_data
  ))
  else $error("%m: fill descriptor dropped or changed before ready");

  sample_held :
  assert property (s_sample_valid && !s_sample_ready && !job_flush |=> s_sample_valid && $stable(
      s_sample_data
  ) && $stable(
      s_sample_last
  ))
  else $error("%m: sample beat dropped or changed before ready");

  // Descriptor geometry
  desc_length :
  assert property (desc_take |-> line_length == WORD_SAMPLES * pitch * decimation + HB_REACH * (decimation - 1))
  else $error("%m: line length %0d does not match pitch %0d at dlog %0d", line_length, pitch, dlog);

  desc_size :
  assert property (desc_take |-> (lines > 0) && (pitch > 0)
      && (lines * pitch <= (s_fill_desc_data[`ILL_FILL_SEARCH] ? `ILL_SEARCH_WORDS : `ILL_REF_WORDS)))
  else $error("%m: fill of %0d lines by %0d words does not fit", lines, pitch);

  // Lines of the DMA match the descriptor
  final_chunk_ends_line :
  assert property (chunk_line_done |-> chunk_take && chunk_last)
  else $error("%m: line's last chunk is not the end of a DMA line");

  if (BMODE == 0) begin : g_rf
    line_end_is_final_chunk :
    assert property (chunk_take && chunk_last |-> chunk_line_done)
    else $error("%m: DMA line ended before the descriptor's samples");
  end

  // Each stage is idle in the cycle after a line, when it flushes its tail
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    stage_tail_free :
    assert property (stage_valid[stage] && stage_last[stage] |=> !stage_valid[stage])
    else $error("%m: stage %0d input in its tail cycle", stage + 1);
  end

  // The writer gets whole lines of a queued fill
  writer_has_fill :
  assert property (writer_valid |-> writer_fill_queued)
  else $error("%m: vector with no fill queued");

  writer_line_long :
  assert property (writer_valid && writer_last |-> int'(writer_vector) + 1 >= 2 * int'(writer_pitch))
  else $error("%m: line ended after %0d vectors, pitch %0d", int'(writer_vector) + 1, writer_pitch);

  // Tile writes
  ref_write_range :
  assert property (m_tile_wr_valid && !m_tile_wr_search |-> m_tile_wr_addr < `ILL_REF_WORDS)
  else $error("%m: reference write at %0d", m_tile_wr_addr);

  flush_quiets :
  assert property (job_flush |=> !m_tile_wr_valid && !fill_done)
  else $error("%m: write or fill done after flush");

  done_pulse :
  assert property (fill_done |=> !fill_done)
  else $error("%m: fill done held");

endmodule
