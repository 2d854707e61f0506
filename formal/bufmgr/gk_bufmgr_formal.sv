// Buffer manager proof harness
module gk_bufmgr_formal
  import gk_pkg::*;
  import gk_bufmgr_pkg::*;
#(
    localparam int unsigned PORT_W = $clog2(NUM_SPLICE_PORTS)
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        alloc_pop_i,
    input logic [          PORT_W-1:0] append_port_i,
    input logic                        tail_write_i,
    input logic [          PORT_W-1:0] tail_port_i,
    input logic [          CELL_W-1:0] tail_next_i,
    input logic                        link_rd_valid_i,
    input logic [          CELL_W-1:0] link_rd_cell_i,
    input logic [NUM_SPLICE_PORTS-1:0] present_i,
    input logic                        watch_pick_i
);

  `include "gk_assert.svh"

  logic                             init_done;
  logic                             wr_slot;
  logic      [      CELL_CNT_W-1:0] free_cells;
  logic                             alloc_valid;
  logic      [          CELL_W-1:0] alloc_cell;
  logic                             pop;
  logic                             link_wr_valid;
  logic      [          CELL_W-1:0] link_wr_cell;
  logic      [          CELL_W-1:0] link_wr_next;
  // Row data is never read, because the row ports are tied off
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [      ROW_DATA_W-1:0] buf_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [          CELL_W-1:0] link_rd_next;
  logic      [NUM_SPLICE_PORTS-1:0] splice_valid;
  logic      [NUM_SPLICE_PORTS-1:0] splice_ready;
  gk_chain_t [NUM_SPLICE_PORTS-1:0] splice;
  logic      [NUM_SPLICE_PORTS-1:0] busy_q;
  gk_chain_t [NUM_SPLICE_PORTS-1:0] build_q;
  gk_chain_t [NUM_SPLICE_PORTS-1:0] build_d;
  // The proof starts from this value to hold reset in its first cycle
  /* verilator lint_off PROCASSINIT */
  logic                             first_q = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic                             collide_q;
  logic                             hazard_splice;
  logic                             hazard_watch_q;
  logic      [       NUM_CELLS-1:0] prefetched_q;
  logic      [          CELL_W-1:0] written_q      [NUM_CELLS];
  logic                             list_check_q;
  logic      [          CELL_W-1:0] list_expect_q;

  // Buffer rows play no part in the cell lists, so the row ports are tied off
  gk_bufmgr u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_o       (init_done),
      .wr_slot_o         (wr_slot),
      .free_cells_o      (free_cells),
      .alloc_valid_o     (alloc_valid),
      .alloc_cell_o      (alloc_cell),
      .alloc_pop_i       (alloc_pop_i),
      .link_wr_valid_i   (link_wr_valid),
      .link_wr_cell_i    (link_wr_cell),
      .link_wr_next_i    (link_wr_next),
      .buf_wr_valid_i    (1'b0),
      .buf_wr_row_i      ('0),
      .buf_wr_data_i     ('0),
      .buf_rd_valid_i    (1'b0),
      .buf_rd_row_i      ('0),
      .buf_rd_data_o     (buf_rd_data),
      .link_rd_valid_i   (link_rd_valid_i),
      .link_rd_cell_i    (link_rd_cell_i),
      .link_rd_next_o    (link_rd_next),
      .ing_splice_valid_i(splice_valid[0]),
      .ing_splice_ready_o(splice_ready[0]),
      .ing_splice_i      (splice[0]),
      .ro_splice_valid_i (splice_valid[1]),
      .ro_splice_ready_o (splice_ready[1]),
      .ro_splice_i       (splice[1]),
      .eg_splice_valid_i (splice_valid[2]),
      .eg_splice_ready_o (splice_ready[2]),
      .eg_splice_i       (splice[2])
  );

  gk_bufmgr_props u_props (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_i    (init_done),
      .free_cells_i   (free_cells),
      .alloc_valid_i  (alloc_valid),
      .alloc_cell_i   (alloc_cell),
      .alloc_pop_i    (alloc_pop_i),
      .link_rd_valid_i(link_rd_valid_i),
      .link_rd_cell_i (link_rd_cell_i),
      .link_rd_next_i (link_rd_next),
      .link_wr_valid_i(link_wr_valid),
      .link_wr_cell_i (link_wr_cell),
      .link_wr_next_i (link_wr_next),
      .splice_valid_i (splice_valid),
      .splice_ready_i (splice_ready),
      .splice_i       (splice),
      .watch_pick_i   (watch_pick_i)
  );

  // Start in reset, then let reset come and go freely
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // Pop only an offered cell, onto a chain not yet presented
  assign pop = alloc_pop_i && alloc_valid;

  always_comb begin
    if (rst_ni && alloc_pop_i) begin
      assume (alloc_valid);
      assume (int'(append_port_i) < NUM_SPLICE_PORTS);
      assume (!busy_q[append_port_i]);
    end
  end

  // Rewrite a tail link only on a chain being built
  always_comb begin
    if (rst_ni && tail_write_i && !pop) begin
      assume (int'(tail_port_i) < NUM_SPLICE_PORTS);
      assume (build_q[tail_port_i].ncells != '0);
      assume (!busy_q[tail_port_i]);
    end
  end

  // Read links in read slots only
  always_comb begin
    if (rst_ni && link_rd_valid_i) begin
      assume (init_done);
      assume (!wr_slot);
    end
  end

  // Append a popped cell and link it behind the chain tail, as the ingress does.
  // A cycle without an append may write any value to a chain tail, which leaves a stale link
  // in the RAM for the free list to overwrite later.
  always_comb begin
    build_d = build_q;
    link_wr_valid = 1'b0;
    link_wr_cell = '0;
    link_wr_next = tail_next_i;
    if (pop) begin
      if (build_q[append_port_i].ncells != '0) begin
        link_wr_valid = 1'b1;
        link_wr_cell  = build_q[append_port_i].tail;
        link_wr_next  = alloc_cell;
      end else begin
        build_d[append_port_i].head = alloc_cell;
      end
      build_d[append_port_i].tail   = alloc_cell;
      build_d[append_port_i].ncells = build_q[append_port_i].ncells + 1'b1;
    end else if (tail_write_i) begin
      link_wr_valid = 1'b1;
      link_wr_cell  = build_q[tail_port_i].tail;
    end
  end

  // Present a chain until it is taken
  always_comb begin
    for (int port = 0; port < NUM_SPLICE_PORTS; port++) begin
      splice_valid[port] = busy_q[port] || (present_i[port] && (build_d[port].ncells != '0));
      splice[port] = build_d[port];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= '0;
      build_q <= '0;
    end else begin
      busy_q <= splice_valid & ~splice_ready;
      for (int port = 0; port < NUM_SPLICE_PORTS; port++) begin
        build_q[port] <= (splice_valid[port] && splice_ready[port]) ? '0 : build_d[port];
      end
    end
  end

  // Check a link read that meets the RAM write is forwarded.
  // The proof reads the RAM model built for synthesis, which returns the old word on such a
  // collision, while the macro returns unknown data; forwarding leaves the RAM word unused.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      collide_q <= 1'b0;
    end else begin
      collide_q <= u_dut.link_rd_en && u_dut.link_wr_en
          && (u_dut.link_rd_addr == u_dut.link_wr_addr);
    end
  end

  `GK_ASSERT(LinkCollisionForwarded, !collide_q || u_dut.fwd_hit_q)

  // Keep every link write as soon as the unit takes it, ahead of the write queue
  always_ff @(posedge clk_i) begin
    if (!u_dut.init_done_q) begin
      written_q[u_dut.init_cell_q] <= u_dut.init_cell_q + 1'b1;
    end
    if (link_wr_valid) begin
      written_q[link_wr_cell] <= link_wr_next;
    end
    if (u_dut.splice_link_valid) begin
      written_q[u_dut.splice_link.addr] <= u_dut.splice_link.next;
    end
  end

  // Check a free-list read returns the latest link, queued or not
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_check_q  <= 1'b0;
      list_expect_q <= '0;
    end else begin
      list_check_q  <= u_dut.pop_go && u_dut.need_read;
      list_expect_q <= written_q[u_dut.head];
    end
  end

  `GK_ASSERT(ListReadCurrent, !list_check_q || (u_dut.link_next == list_expect_q))

  // Track the cells waiting in the prefetch FIFO
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefetched_q <= '0;
    end else begin
      prefetched_q <= (prefetched_q & ~(pop ? (NUM_CELLS'(1) << alloc_cell) : '0))
          | (u_dut.pop_go ? (NUM_CELLS'(1) << u_dut.head) : '0);
    end
  end

  // Check the list moves only a free cell that is not already prefetched
  `GK_ASSERT_NEVER(ListHeadFree,
                   u_dut.pop_go && (u_props.held_q[u_dut.head] || prefetched_q[u_dut.head]))

  // Mark a watched splice made behind a full prefetch FIFO
  assign hazard_splice = u_dut.splice_go && (u_dut.count_q == CELL_CNT_W'(1))
      && (int'(u_dut.fifo_count_q) == PREFETCH_DEPTH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hazard_watch_q <= 1'b0;
    end else if (!u_props.watch_q) begin
      hazard_watch_q <= hazard_splice && watch_pick_i;
    end
  end

  // Reach the list hazards and the hand-out checks
  ForwardedPop :
  cover property (@(posedge clk_i) rst_ni && u_dut.pop_go && u_dut.need_read && u_dut.lookup_hit);
  SpliceBehindFullFifo :
  cover property (@(posedge clk_i) rst_ni && hazard_splice);
  HazardHeadHandedOut :
  cover property (@(posedge clk_i) rst_ni && hazard_watch_q
      && u_props.watch_q && pop && (u_props.watch_left_q == '0));
  AllCellsHeld :
  cover property (@(posedge clk_i) rst_ni && (u_props.held_q == '1));
  ThreeSplices :
  cover property (@(posedge clk_i) rst_ni && (splice_valid == '1));

endmodule
