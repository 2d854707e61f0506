// Proof checks bound into the top level
`ifndef GK_LOOPBACK

bind gk_reorder gk_reorder_order_props u_order_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .arrive_i        (desc_valid_i),
    .arrive_head_i   (desc_i.head),
    .issue_i         (in_pop),
    .issue_desc_i    (in_head.desc),
    .issue_slice_en_i(issue_op.slice_en),
    .enq_i           (enq_valid_o && enq_ready_i),
    .enq_head_i      (enq_head_o),
    .splice_i        (splice_valid_o && splice_ready_i),
    .splice_head_i   (splice_o.head)
);

bind gk_tm gk_cells_props u_cells_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .init_done_i  (bufmgr_init_done),
    .free_cells_i (free_cells),
    .alloc_pop_i  (alloc_pop && alloc_valid),
    .desc_valid_i (desc_valid),
    .desc_i       (desc),
    .ing_splice_i (ing_splice_valid && ing_splice_ready),
    .ing_chain_i  (ing_splice),
    .ro_enq_i     (enq_valid && enq_ready),
    .ro_enq_head_i(enq_head),
    .ro_splice_i  (ro_splice_valid && ro_splice_ready),
    .ro_chain_i   (ro_splice),
    .eg_splice_i  (eg_splice_valid && eg_splice_ready),
    .eg_chain_i   (eg_splice),
    .held_count_i (u_reorder.held_count_q)
);

`endif
