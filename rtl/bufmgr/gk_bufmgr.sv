// Packet buffer and cell free list
module gk_bufmgr
  import gk_pkg::*;
  import gk_bufmgr_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    output logic                       init_done_o,
    output logic                       wr_slot_o,
    output logic      [CELL_CNT_W-1:0] free_cells_o,
    output logic                       alloc_valid_o,
    output logic      [    CELL_W-1:0] alloc_cell_o,
    input  logic                       alloc_pop_i,
    input  logic                       link_wr_valid_i,
    input  logic      [    CELL_W-1:0] link_wr_cell_i,
    input  logic      [    CELL_W-1:0] link_wr_next_i,
    input  logic                       buf_wr_valid_i,
    input  logic      [     ROW_W-1:0] buf_wr_row_i,
    input  logic      [ROW_DATA_W-1:0] buf_wr_data_i,
    input  logic                       buf_rd_valid_i,
    input  logic      [     ROW_W-1:0] buf_rd_row_i,
    output logic      [ROW_DATA_W-1:0] buf_rd_data_o,
    input  logic                       link_rd_valid_i,
    input  logic      [    CELL_W-1:0] link_rd_cell_i,
    output logic      [    CELL_W-1:0] link_rd_next_o,
    input  logic                       ing_splice_valid_i,
    output logic                       ing_splice_ready_o,
    input  gk_chain_t                  ing_splice_i,
    input  logic                       ro_splice_valid_i,
    output logic                       ro_splice_ready_o,
    input  gk_chain_t                  ro_splice_i,
    input  logic                       eg_splice_valid_i,
    output logic                       eg_splice_ready_o,
    input  gk_chain_t                  eg_splice_i
);

  `include "gk_assert.svh"

  localparam int unsigned FIFO_PTR_W = $clog2(PREFETCH_DEPTH);
  localparam int unsigned FIFO_COUNT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned PORT_W = $clog2(NUM_SPLICE_PORTS);

  logic                               wr_slot_q;
  logic                               init_done_q;
  logic        [          CELL_W-1:0] init_cell_q;

  logic                               buf_req;
  logic        [           ROW_W-1:0] buf_addr;

  logic        [NUM_SPLICE_PORTS-1:0] splice_valid;
  logic        [NUM_SPLICE_PORTS-1:0] splice_grant;
  logic        [NUM_SPLICE_PORTS-1:0] splice_ready;
  gk_chain_t   [NUM_SPLICE_PORTS-1:0] splice_chain;
  gk_chain_t                          chain;
  logic        [          PORT_W-1:0] rr_q;
  logic        [          PORT_W-1:0] rr_d;
  logic                               splice_open;
  logic                               splice_go;

  logic                               linkq_room;
  logic                               linkq_wr_valid;
  gk_link_wr_t                        linkq_wr;
  logic                               splice_link_valid;
  gk_link_wr_t                        splice_link;
  gk_link_wr_t                        ing_link;
  logic                               lookup_hit;
  logic        [          CELL_W-1:0] lookup_next;

  logic                               link_rd_en;
  logic        [          CELL_W-1:0] link_rd_addr;
  logic        [          CELL_W-1:0] link_rdata;
  logic                               link_wr_en;
  logic        [          CELL_W-1:0] link_wr_addr;
  logic        [          CELL_W-1:0] link_wr_data;
  logic                               fwd_hit_q;
  logic        [          CELL_W-1:0] fwd_next_q;
  logic        [          CELL_W-1:0] link_next;

  logic        [          CELL_W-1:0] head_q;
  logic        [          CELL_W-1:0] head_d;
  logic                               head_pending_q;
  logic                               head_pending_d;
  logic        [          CELL_W-1:0] head;
  logic        [          CELL_W-1:0] tail_q;
  logic        [          CELL_W-1:0] tail_d;
  logic        [      CELL_CNT_W-1:0] count_q;
  logic        [      CELL_CNT_W-1:0] count_d;
  logic        [      CELL_CNT_W-1:0] remain;
  logic                               need_read;
  logic                               pop_go;

  logic        [          CELL_W-1:0] fifo_q            [PREFETCH_DEPTH];
  logic        [      FIFO_PTR_W-1:0] fifo_rd_q;
  logic        [      FIFO_PTR_W-1:0] fifo_wr_q;
  logic        [    FIFO_COUNT_W-1:0] fifo_count_q;
  logic                               fifo_pop;

  // Alternate write and read slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_slot_q <= 1'b1;
    end else begin
      wr_slot_q <= !wr_slot_q;
    end
  end

  assign wr_slot_o = wr_slot_q;

  // Sweep the link RAM into one list
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_cell_q <= '0;
    end else if (!init_done_q) begin
      init_cell_q <= init_cell_q + 1'b1;
      if (init_cell_q == CELL_W'(NUM_CELLS - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // Packet buffer
  // The request is held low in reset, because the buffer's macro enables take no reset and are
  // cleared from it at the first falling edge.
  assign buf_req = rst_ni && (wr_slot_q ? buf_wr_valid_i : buf_rd_valid_i);
  assign buf_addr = wr_slot_q ? buf_wr_row_i : buf_rd_row_i;

  gk_ram_1rw #(
      .DEPTH              (NUM_ROWS),
      .WIDTH              (ROW_DATA_W),
      .READ_LATENCY       (BUF_READ_LATENCY),
      .DEEP_TILES         (1'b1),
      .FALLING_EDGE_INPUTS(1'b1)
  ) u_buffer (
      .clk_i  (clk_i),
      .req_i  (buf_req),
      .we_i   (wr_slot_q),
      .addr_i (buf_addr),
      .wdata_i(buf_wr_data_i),
      .rdata_o(buf_rd_data_o)
  );

  // Pick one splice per cycle, round robin
  assign splice_valid = {eg_splice_valid_i, ro_splice_valid_i, ing_splice_valid_i};
  assign splice_chain[0] = ing_splice_i;
  assign splice_chain[1] = ro_splice_i;
  assign splice_chain[2] = eg_splice_i;
  assign splice_open = init_done_q && linkq_room;

  always_comb begin
    int unsigned port;
    splice_grant = '0;
    chain = splice_chain[0];
    rr_d = rr_q;
    for (int k = 0; k < NUM_SPLICE_PORTS; k++) begin
      port = int'(rr_q) + k;
      if (port >= NUM_SPLICE_PORTS) begin
        port = port - NUM_SPLICE_PORTS;
      end
      if ((splice_grant == '0) && splice_valid[port]) begin
        splice_grant[port] = 1'b1;
        chain = splice_chain[port];
        rr_d = (port == NUM_SPLICE_PORTS - 1) ? '0 : PORT_W'(port + 1);
      end
    end
  end

  assign splice_go = splice_open && (splice_grant != '0);
  assign splice_ready = {NUM_SPLICE_PORTS{splice_open}} & splice_grant;
  assign ing_splice_ready_o = splice_ready[0];
  assign ro_splice_ready_o = splice_ready[1];
  assign eg_splice_ready_o = splice_ready[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
    end else if (splice_go) begin
      rr_q <= rr_d;
    end
  end

  // Queue link writes ahead of the write port
  assign ing_link.addr = link_wr_cell_i;
  assign ing_link.next = link_wr_next_i;

  gk_bufmgr_linkq u_linkq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ing_valid_i   (link_wr_valid_i),
      .ing_i         (ing_link),
      .splice_valid_i(splice_link_valid),
      .splice_i      (splice_link),
      .wr_valid_o    (linkq_wr_valid),
      .wr_o          (linkq_wr),
      .room_o        (linkq_room),
      .lookup_cell_i (link_rd_addr),
      .lookup_hit_o  (lookup_hit),
      .lookup_next_o (lookup_next)
  );

  // Cell-link RAM
  assign link_wr_en   = init_done_q ? linkq_wr_valid : 1'b1;
  assign link_wr_addr = init_done_q ? linkq_wr.addr : init_cell_q;
  assign link_wr_data = init_done_q ? linkq_wr.next : init_cell_q + 1'b1;

  assign link_rd_en   = link_rd_valid_i || (pop_go && need_read);
  assign link_rd_addr = link_rd_valid_i ? link_rd_cell_i : head;

  gk_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(CELL_W)
  ) u_links (
      .clk_i    (clk_i),
      .rd_en_i  (link_rd_en),
      .rd_addr_i(link_rd_addr),
      .rd_data_o(link_rdata),
      .wr_en_i  (link_wr_en),
      .wr_addr_i(link_wr_addr),
      .wr_data_i(link_wr_data)
  );

  // Take a queued write to the read address instead of the RAM word.
  // The entry being written this cycle is still in the queue, which
  // covers the read-write collision of the RAM.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_hit_q  <= 1'b0;
      fwd_next_q <= '0;
    end else begin
      fwd_hit_q  <= lookup_hit;
      fwd_next_q <= lookup_next;
    end
  end

  assign link_next = fwd_hit_q ? fwd_next_q : link_rdata;
  assign link_rd_next_o = link_next;

  // Pop the free list into the prefetch FIFO
  assign head = head_pending_q ? link_next : head_q;
  assign need_read = (count_q > CELL_CNT_W'(1));
  assign pop_go = init_done_q && (count_q != '0) && (int'(fifo_count_q) < PREFETCH_DEPTH)
      && !(need_read && link_rd_valid_i);
  assign remain = count_q - CELL_CNT_W'(pop_go);

  // Splice a chain onto the tail, or make it the list when empty
  always_comb begin
    head_d = head;
    head_pending_d = pop_go && need_read;
    tail_d = tail_q;
    count_d = remain;
    splice_link_valid = 1'b0;
    splice_link.addr = tail_q;
    splice_link.next = chain.head;
    if (splice_go) begin
      tail_d = chain.tail;
      if (remain == '0) begin
        head_d = chain.head;
        head_pending_d = 1'b0;
        count_d = CELL_CNT_W'(chain.ncells);
      end else begin
        splice_link_valid = 1'b1;
        count_d = remain + CELL_CNT_W'(chain.ncells);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      head_pending_q <= 1'b0;
      tail_q <= CELL_W'(NUM_CELLS - 1);
      count_q <= CELL_CNT_W'(NUM_CELLS);
    end else begin
      head_q <= head_d;
      head_pending_q <= head_pending_d;
      tail_q <= tail_d;
      count_q <= count_d;
    end
  end

  // Prefetch FIFO
  assign fifo_pop = alloc_pop_i && alloc_valid_o;

  always_ff @(posedge clk_i) begin
    if (pop_go) begin
      fifo_q[fifo_wr_q] <= head;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_rd_q <= '0;
      fifo_wr_q <= '0;
      fifo_count_q <= '0;
    end else begin
      fifo_rd_q <= fifo_rd_q + FIFO_PTR_W'(fifo_pop);
      fifo_wr_q <= fifo_wr_q + FIFO_PTR_W'(pop_go);
      fifo_count_q <= fifo_count_q + FIFO_COUNT_W'(pop_go) - FIFO_COUNT_W'(fifo_pop);
    end
  end

  assign alloc_valid_o = (fifo_count_q != '0);
  assign alloc_cell_o  = fifo_q[fifo_rd_q];
  assign free_cells_o  = count_q + CELL_CNT_W'(fifo_count_q);

  // Check slot discipline
  `GK_ASSERT(BufWriteInWriteSlot, !buf_wr_valid_i || wr_slot_q)
  `GK_ASSERT(BufReadInReadSlot, !buf_rd_valid_i || !wr_slot_q)
  `GK_ASSERT(LinkReadInReadSlot, !link_rd_valid_i || !wr_slot_q)
  `GK_ASSERT_KNOWN(BufRequestKnown, buf_req)

  // Check handshakes
  `GK_ASSERT(AllocPopWhenValid, !alloc_pop_i || alloc_valid_o)
  `GK_ASSERT(NoLinkWriteDuringInit, !link_wr_valid_i || init_done_q)
  `GK_ASSERT(SpliceNotEmpty, !splice_go || (chain.ncells != '0))
  // Check a waiting splice stays and keeps its chain
  logic      [NUM_SPLICE_PORTS-1:0] splice_held_q;
  gk_chain_t [NUM_SPLICE_PORTS-1:0] splice_chain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      splice_held_q  <= '0;
      splice_chain_q <= '0;
    end else begin
      splice_held_q  <= splice_valid & ~splice_ready;
      splice_chain_q <= splice_chain;
    end
  end

  for (genvar port = 0; port < NUM_SPLICE_PORTS; port++) begin : gen_splice_check
    `GK_ASSERT(SpliceStays, !splice_held_q[port] || splice_valid[port])
    `GK_ASSERT(SpliceStable, !splice_held_q[port] || (splice_chain[port] == splice_chain_q[port]))
  end

  // Check the free list never underflows
  `GK_ASSERT(ListPopNotEmpty, !pop_go || (count_q != '0))
  `GK_ASSERT(FreeCellsInRange, free_cells_o <= CELL_CNT_W'(NUM_CELLS))
  `GK_ASSERT_KNOWN(HeadKnown, head_pending_q ? head : '0)

  `GK_ASSERT_STATIC(CellsPow2, (1 << CELL_W) == NUM_CELLS)
  `GK_ASSERT_STATIC(FifoDepthPow2, (1 << FIFO_PTR_W) == PREFETCH_DEPTH)

`ifndef SYNTHESIS
  // Track cells handed out, to check the cell count and double allocation
  logic [CELL_CNT_W-1:0] out_count_q;
  logic                  cell_out_q   [NUM_CELLS];
  logic [    CELL_W-1:0] shadow_link_q[NUM_CELLS];
  logic                  alloc_twice;
  logic                  splice_bad;

  always_comb begin
    logic [CELL_W-1:0] walk;
    alloc_twice = fifo_pop && cell_out_q[alloc_cell_o];
    splice_bad = 1'b0;
    walk = chain.head;
    if (splice_go) begin
      for (int k = 0; k < int'(chain.ncells); k++) begin
        if (!cell_out_q[walk] && !(fifo_pop && (alloc_cell_o == walk))) begin
          splice_bad = 1'b1;
        end
        if (k == int'(chain.ncells) - 1) begin
          if (walk != chain.tail) begin
            splice_bad = 1'b1;
          end
        end else if (link_wr_valid_i && (link_wr_cell_i == walk)) begin
          walk = link_wr_next_i;
        end else begin
          walk = shadow_link_q[walk];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    logic [CELL_W-1:0] walk;
    if (!rst_ni) begin
      out_count_q <= '0;
      for (int i = 0; i < NUM_CELLS; i++) begin
        cell_out_q[i] <= 1'b0;
      end
    end else begin
      if (link_wr_valid_i) begin
        shadow_link_q[link_wr_cell_i] <= link_wr_next_i;
      end
      if (fifo_pop) begin
        cell_out_q[alloc_cell_o] <= 1'b1;
      end
      if (splice_go) begin
        walk = chain.head;
        for (int k = 0; k < int'(chain.ncells); k++) begin
          cell_out_q[walk] <= 1'b0;
          if (link_wr_valid_i && (link_wr_cell_i == walk)) begin
            walk = link_wr_next_i;
          end else begin
            walk = shadow_link_q[walk];
          end
        end
      end
      out_count_q <= out_count_q + CELL_CNT_W'(fifo_pop)
          - (splice_go ? CELL_CNT_W'(chain.ncells) : '0);
    end
  end

  `GK_ASSERT(CellCount, free_cells_o + out_count_q == CELL_CNT_W'(NUM_CELLS))
  `GK_ASSERT_NEVER(NoDoubleAlloc, alloc_twice)
  `GK_ASSERT_NEVER(SpliceOwnedChain, splice_bad)
`endif

endmodule
