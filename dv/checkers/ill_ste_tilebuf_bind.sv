// Checker bind for the tile buffers

// The checker sits in the top level to see the fill descriptors, kernel descriptors and releases
// that decide which unit owns each half
bind ill_ste_top ill_ste_tilebuf_checker u_tilebuf_checker (
    .aclk(aclk),
    .aresetn(aresetn),
    .s_tile_wr_valid(tile_wr_valid),
    .s_tile_wr_search(tile_wr_search),
    .s_tile_wr_half(tile_wr_half),
    .s_tile_wr_addr(tile_wr_addr),
    .tile_rd_valid(tile_rd_valid),
    .tile_rd_advance(tile_rd_advance),
    .tile_rd_half(tile_rd_half),
    .tile_rd_search_addr(tile_rd_search_addr),
    .tile_rd_ref_addr(tile_rd_ref_addr),
    .tile_rd_search_data(tile_rd_search_data),
    .tile_rd_ref_data(tile_rd_ref_data),
    .job_flush(job_flush),
    .fill_desc_valid(fill_desc_valid),
    .fill_desc_data(fill_desc_data),
    .fill_done(fill_done),
    .fill_done_search(fill_done_search),
    .fill_done_half(fill_done_half),
    .kdesc_valid(kdesc_valid),
    .kdesc_ready(kdesc_ready),
    .kdesc_data(kdesc_data),
    .tile_release(tile_release),
    .tile_release_half(tile_release_half)
);
