// Buffer manager checks in simulation
bind gk_bufmgr gk_bufmgr_props u_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .init_done_i    (init_done_o),
    .free_cells_i   (free_cells_o),
    .alloc_valid_i  (alloc_valid_o),
    .alloc_cell_i   (alloc_cell_o),
    .alloc_pop_i    (alloc_pop_i),
    .link_rd_valid_i(link_rd_valid_i),
    .link_rd_cell_i (link_rd_cell_i),
    .link_rd_next_i (link_rd_next_o),
    .link_wr_valid_i(link_wr_valid_i),
    .link_wr_cell_i (link_wr_cell_i),
    .link_wr_next_i (link_wr_next_i),
    .splice_valid_i (splice_valid),
    .splice_ready_i (splice_ready),
    .splice_i       (splice_chain),
    .watch_pick_i   (1'b1)
);
