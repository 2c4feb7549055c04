// Checker bind for the pyramid filter

bind ill_ste_pyramid ill_ste_pyramid_checker #(
    .BMODE(BMODE)
) u_pyramid_checker (
    .aclk(aclk),
    .aresetn(aresetn),
    .job_flush(job_flush),
    .s_fill_desc_valid(s_fill_desc_valid),
    .s_fill_desc_ready(s_fill_desc_ready),
    .s_fill_desc_data(s_fill_desc_data),
    .s_sample_valid(s_sample_valid),
    .s_sample_ready(s_sample_ready),
    .s_sample_data(s_sample_data),
    .s_sample_last(s_sample_last),
    .m_tile_wr_valid(m_tile_wr_valid),
    .m_tile_wr_search(m_tile_wr_search),
    .m_tile_wr_addr(m_tile_wr_addr),
    .fill_done(fill_done),
    .chunk_valid(chunk_valid),
    .chunk_ready(chunk_ready),
    .chunk_last(chunk_last),
    .chunk_line_done(chunk_line_done),
    .stage_valid({
      g_stage[3].u_halfband.s_valid, g_stage[2].u_halfband.s_valid, g_stage[1].u_halfband.s_valid
    }),
    .stage_last({
      g_stage[3].u_halfband.s_last, g_stage[2].u_halfband.s_last, g_stage[1].u_halfband.s_last
    }),
    .writer_valid(u_writer.s_valid),
    .writer_last(u_writer.s_last),
    .writer_fill_queued(info_valid),
    .writer_vector(u_writer.vector_reg),
    .writer_pitch(u_writer.fill_pitch),
    .launch(launch),
    .mean_busy(mean_busy),
    .insert_chunk_valid(insert_chunk_valid),
    .insert_chunk_data(insert_chunk_data)
);

bind ill_ste_pyramid_mean ill_ste_pyramid_mean_checker #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_mean_checker (
    .clk(clk),
    .aresetn(aresetn),
    .flush(flush),
    .start(start),
    .start_log(start_log),
    .start_head(start_head),
    .busy(busy),
    .s_chunk_valid(s_chunk_valid),
    .s_chunk_ready(s_chunk_ready),
    .chunk_line_done(chunk_line_done),
    .m_chunk_valid(m_chunk_valid),
    .m_chunk_ready(m_chunk_ready),
    .m_chunk_data(m_chunk_data),
    .line_end(line_end),
    .pop(pop),
    .chunk_count(chunk_reg),
    .chunks(chunks_reg),
    .credits(credit_reg),
    .queue_count(queue_count),
    .queue_push(queue_push),
    .queue_ready(queue_ready),
    .stage_main({
      x_valid_reg && x_main_reg,
      diff_valid_reg && diff_main_reg,
      quad_valid_reg && quad_main_reg,
      prefix_valid_reg && prefix_main_reg,
      sum_valid_reg,
      level_valid_reg
    })
);
