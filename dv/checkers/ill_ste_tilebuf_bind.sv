// Checker bind for the tile buffers

bind ill_ste_tilebuf ill_ste_tilebuf_checker u_tilebuf_checker (
    .aclk(aclk),
    .aresetn(aresetn),
    .s_tile_wr_valid(s_tile_wr_valid),
    .s_tile_wr_search(s_tile_wr_search),
    .s_tile_wr_half(s_tile_wr_half),
    .s_tile_wr_addr(s_tile_wr_addr),
    .tile_rd_valid(tile_rd_valid),
    .tile_rd_advance(tile_rd_advance),
    .tile_rd_half(tile_rd_half),
    .tile_rd_search_addr(tile_rd_search_addr),
    .tile_rd_ref_addr(tile_rd_ref_addr),
    .tile_rd_search_data(tile_rd_search_data),
    .tile_rd_ref_data(tile_rd_ref_data)
);
