// Buffer manager unit testbench
`timescale 1ns / 1ps

module tb_bufmgr;

  import gk_pkg::*;

  localparam int N = NUM_CELLS;
  localparam int CYCLE_LIMIT = 2_000_000;
  localparam int MAX_CHAIN = 6;
  localparam int ROW_READ_CYCLES = 2;

  typedef int cell_list_t[$];

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  logic init_done;
  logic wr_slot;
  logic [CELL_CNT_W-1:0] free_cells;
  logic alloc_valid;
  logic [CELL_W-1:0] alloc_cell;
  logic alloc_pop;
  logic link_wr_valid;
  logic [CELL_W-1:0] link_wr_cell;
  logic [CELL_W-1:0] link_wr_next;
  logic buf_wr_valid;
  logic [ROW_W-1:0] buf_wr_row;
  logic [ROW_DATA_W-1:0] buf_wr_data;
  logic buf_rd_valid;
  logic [ROW_W-1:0] buf_rd_row;
  logic [ROW_DATA_W-1:0] buf_rd_data;
  logic link_rd_valid;
  logic [CELL_W-1:0] link_rd_cell;
  logic [CELL_W-1:0] link_rd_next;
  logic [2:0] splice_valid;
  logic [2:0] splice_ready;
  gk_chain_t splice[3];

  gk_bufmgr u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_o       (init_done),
      .wr_slot_o         (wr_slot),
      .free_cells_o      (free_cells),
      .alloc_valid_o     (alloc_valid),
      .alloc_cell_o      (alloc_cell),
      .alloc_pop_i       (alloc_pop),
      .link_wr_valid_i   (link_wr_valid),
      .link_wr_cell_i    (link_wr_cell),
      .link_wr_next_i    (link_wr_next),
      .buf_wr_valid_i    (buf_wr_valid),
      .buf_wr_row_i      (buf_wr_row),
      .buf_wr_data_i     (buf_wr_data),
      .buf_rd_valid_i    (buf_rd_valid),
      .buf_rd_row_i      (buf_rd_row),
      .buf_rd_data_o     (buf_rd_data),
      .link_rd_valid_i   (link_rd_valid),
      .link_rd_cell_i    (link_rd_cell),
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

  always #5 clk_i = !clk_i;

  // Model free list, in hand-out order
  int free_list[$];
  bit handed_out[int];
  int link_model[int];
  logic [ROW_DATA_W-1:0] row_model[int];

  // Packets being built, closed and presented for splicing
  cell_list_t building;
  int building_length;
  cell_list_t closed[$];
  cell_list_t presented[3];
  logic [2:0] splice_ready_seen;
  int splices_accepted;
  int pops;

  // Reads waiting for their data
  bit link_check;
  int link_expect;
  bit row_check[ROW_READ_CYCLES];
  logic [ROW_DATA_W-1:0] row_expect[ROW_READ_CYCLES];
  int link_reads;
  int row_reads;

  longint cycle;
  longint total_cycles;
  int errors;
  int passed;
  int failed;

  // Traffic knobs, in percent per cycle
  int pop_rate;
  int splice_rate;
  int read_rate;
  int write_rate;
  int keep_free;

  function automatic void error(string text);
    errors++;
    if (errors < 30) begin
      $display("[%0d] ERROR %s", cycle, text);
    end
  endfunction

  // Watch every cycle at mid-cycle, after the drivers have settled
  always @(negedge clk_i) begin
    #2;
    if (!rst_ni) begin
      cycle = 0;
      link_check = 1'b0;
      for (int k = 0; k < ROW_READ_CYCLES; k++) begin
        row_check[k] = 1'b0;
      end
    end else begin
      // Check slots and the free count
      if (wr_slot !== ((cycle % 2) == 0)) begin
        error($sformatf("wr_slot_o %0d in cycle %0d", wr_slot, cycle));
      end
      if (init_done && (int'(free_cells) != free_list.size())) begin
        error($sformatf("free_cells_o %0d, model %0d", free_cells, free_list.size()));
      end
      if (!init_done && ((splice_ready != '0) || alloc_valid)) begin
        error("ready or valid during the init sweep");
      end
      if (alloc_valid && (free_list.size() == 0)) begin
        error("alloc_valid_o with an empty model free list");
      end

      // Check link data read one cycle before and row data read two cycles before
      if (link_check && (int'(link_rd_next) != link_expect)) begin
        error($sformatf("link read %0d, expected %0d", link_rd_next, link_expect));
      end
      if (row_check[ROW_READ_CYCLES-1] &&
          (buf_rd_data !== row_expect[ROW_READ_CYCLES-1])) begin
        error("row read data mismatch");
      end
      link_check = 1'b0;
      for (int k = ROW_READ_CYCLES - 1; k > 0; k--) begin
        row_check[k]  = row_check[k-1];
        row_expect[k] = row_expect[k-1];
      end
      row_check[0] = 1'b0;

      // Take reads before this cycle's writes
      if (link_rd_valid) begin
        link_check  = 1'b1;
        link_expect = link_model[int'(link_rd_cell)];
        link_reads++;
      end
      if (buf_rd_valid) begin
        row_check[0]  = 1'b1;
        row_expect[0] = row_model[int'(buf_rd_row)];
        row_reads++;
      end

      // Check each hand-out against the model order
      if (alloc_pop && alloc_valid) begin
        if (free_list.size() == 0) begin
          error("pop from an empty model list");
        end else begin
          int want;
          want = free_list.pop_front();
          if (int'(alloc_cell) != want) begin
            error($sformatf("allocated cell %0d, model %0d", alloc_cell, want));
          end
          if (handed_out.exists(int'(alloc_cell))) begin
            error($sformatf("cell %0d handed out twice", alloc_cell));
          end
          handed_out[int'(alloc_cell)] = 1'b1;
          pops++;
        end
      end

      // Apply writes
      if (link_wr_valid) begin
        link_model[int'(link_wr_cell)] = int'(link_wr_next);
      end
      if (buf_wr_valid) begin
        row_model[int'(buf_wr_row)] = buf_wr_data;
      end

      // Append spliced chains in acceptance order
      for (int port = 0; port < 3; port++) begin
        if (splice_valid[port] && splice_ready[port]) begin
          foreach (presented[port][i]) begin
            int c;
            c = presented[port][i];
            if (!handed_out.exists(c)) begin
              error($sformatf("spliced cell %0d was not handed out", c));
            end
            handed_out.delete(c);
            link_model.delete(c);
            free_list.push_back(c);
          end
          splices_accepted++;
        end
      end

      cycle++;
      total_cycles++;
      if (total_cycles > CYCLE_LIMIT) begin
        $display("[%0d] watchdog expired", cycle);
        $display("%0d passed, %0d failed", passed, failed + 1);
        $finish;
      end
    end
  end

  // Idle all inputs
  task automatic idle_inputs();
    alloc_pop = 1'b0;
    link_wr_valid = 1'b0;
    link_wr_cell = '0;
    link_wr_next = '0;
    buf_wr_valid = 1'b0;
    buf_wr_row = '0;
    buf_wr_data = '0;
    buf_rd_valid = 1'b0;
    buf_rd_row = '0;
    link_rd_valid = 1'b0;
    link_rd_cell = '0;
    splice_valid = '0;
    for (int port = 0; port < 3; port++) begin
      splice[port] = '0;
    end
  endtask

  // Reset and check the init sweep length
  task automatic reset_dut();
    @(posedge clk_i);
    #1;
    rst_ni = 1'b0;
    idle_inputs();
    free_list.delete();
    for (int c = 0; c < N; c++) begin
      free_list.push_back(c);
    end
    handed_out.delete();
    link_model.delete();
    row_model.delete();
    building.delete();
    closed.delete();
    for (int port = 0; port < 3; port++) begin
      presented[port].delete();
    end
    repeat (3) @(posedge clk_i);
    #1;
    rst_ni = 1'b1;
    #1;
    while (!init_done) begin
      @(posedge clk_i);
      #1;
      if (cycle > N + 10) begin
        error("init sweep did not end");
        break;
      end
    end
    if (cycle != N) begin
      error($sformatf("init_done_o rose in cycle %0d, expected %0d", cycle, N));
    end
    if (int'(free_cells) != N) begin
      error($sformatf("free_cells_o %0d after init", free_cells));
    end
    if (alloc_valid) begin
      error("alloc_valid_o before the first prefetch");
    end
    @(posedge clk_i);
    #1;
    if (!alloc_valid || (int'(alloc_cell) != 0)) begin
      error($sformatf("first cell not offered in cycle %0d", cycle));
    end
  endtask

  function automatic logic [ROW_DATA_W-1:0] random_row();
    logic [ROW_DATA_W-1:0] data;
    for (int i = 0; i < ROW_DATA_W / 32; i++) begin
      data[i*32+:32] = $urandom();
    end
    return data;
  endfunction

  // Pick a cell of a packet still held by the testbench with a known link
  function automatic int linked_cell();
    int tries = 0;
    while (tries < 8) begin
      if ((closed.size() != 0) && ($urandom_range(1) == 0)) begin
        cell_list_t p = closed[$urandom_range(closed.size()-1)];
        if (p.size() > 1) begin
          return p[$urandom_range(p.size()-2)];
        end
      end else if (building.size() > 1) begin
        return building[$urandom_range(building.size()-2)];
      end
      tries++;
    end
    return -1;
  endfunction

  // Drive one cycle of traffic with the current knobs
  // Inputs change just after the rising edge, because the buffer takes its row inputs at the
  // falling edge.
  task automatic traffic_cycle();
    @(posedge clk_i);
    #1;
    alloc_pop = 1'b0;
    link_wr_valid = 1'b0;
    buf_wr_valid = 1'b0;
    buf_rd_valid = 1'b0;
    link_rd_valid = 1'b0;

    // Drop splices accepted in the last cycle
    for (int port = 0; port < 3; port++) begin
      if (splice_valid[port] && splice_ready_seen[port]) begin
        splice_valid[port] = 1'b0;
        presented[port].delete();
      end
    end

    // Allocate a cell and link it behind the packet being built
    if (alloc_valid && ($urandom_range(99) < pop_rate) && (free_list.size() > keep_free)) begin
      alloc_pop = 1'b1;
      if (building.size() == 0) begin
        building_length = $urandom_range(1, MAX_CHAIN);
      end else begin
        link_wr_valid = 1'b1;
        link_wr_cell  = CELL_W'(building[$]);
        link_wr_next  = alloc_cell;
      end
      building.push_back(int'(alloc_cell));
      if (building.size() == building_length) begin
        closed.push_back(building);
        building.delete();
      end
    end

    // Write a row of a held cell in a write slot, read one back in a read slot
    if (wr_slot && (handed_out.size() != 0) && ($urandom_range(99) < write_rate)) begin
      int c = linked_cell();
      if (c >= 0) begin
        buf_wr_valid = 1'b1;
        buf_wr_row   = {CELL_W'(c), 1'($urandom_range(1))};
        buf_wr_data  = random_row();
      end
    end
    if (!wr_slot && (row_model.size() != 0) && ($urandom_range(99) < read_rate)) begin
      int row;
      void'(row_model.first(row));
      for (int skip = $urandom_range(7); skip > 0; skip--) begin
        if (!row_model.next(row)) begin
          void'(row_model.first(row));
        end
      end
      buf_rd_valid = 1'b1;
      buf_rd_row   = ROW_W'(row);
    end

    // Read a next-cell pointer in a read slot, as the egress does
    if (!wr_slot && ($urandom_range(99) < read_rate)) begin
      int c = linked_cell();
      if ((c >= 0) && link_model.exists(c)) begin
        link_rd_valid = 1'b1;
        link_rd_cell  = CELL_W'(c);
      end
    end

    // Present closed packets on the splice ports
    for (int port = 0; port < 3; port++) begin
      if (!splice_valid[port] && (closed.size() != 0) && ($urandom_range(99) < splice_rate)) begin
        int pick = $urandom_range(closed.size() - 1);
        presented[port] = closed[pick];
        closed.delete(pick);
        splice_valid[port]  = 1'b1;
        splice[port].head   = CELL_W'(presented[port][0]);
        splice[port].tail   = CELL_W'(presented[port][$]);
        splice[port].ncells = PKT_CELLS_W'(presented[port].size());
      end
    end
    #1;
    splice_ready_seen = splice_ready;
  endtask

  // Run traffic for a number of cycles
  task automatic traffic(int cycles);
    repeat (cycles) begin
      traffic_cycle();
    end
  endtask

  // Close the open packet and splice everything back
  task automatic return_all();
    int saved_pop = pop_rate;
    int saved_splice = splice_rate;
    int guard = 0;
    pop_rate = 0;
    splice_rate = 100;
    if (building.size() != 0) begin
      closed.push_back(building);
      building.delete();
    end
    while (((closed.size() != 0) || (splice_valid != '0)) && (guard < 20 * N)) begin
      traffic_cycle();
      guard++;
    end
    traffic_cycle();
    pop_rate = saved_pop;
    splice_rate = saved_splice;
    @(posedge clk_i);
    #1;
    alloc_pop = 1'b0;
    link_wr_valid = 1'b0;
    buf_wr_valid = 1'b0;
    buf_rd_valid = 1'b0;
    link_rd_valid = 1'b0;
    repeat (8) @(posedge clk_i);
    #1;
    if ((free_list.size() != N) || (int'(free_cells) != N)) begin
      error($sformatf(
            "after return, model %0d and design %0d free cells", free_list.size(), free_cells));
    end
  endtask

  task automatic set_rates(int pop, int splice_percent, int read, int write, int keep);
    pop_rate = pop;
    splice_rate = splice_percent;
    read_rate = read;
    write_rate = write;
    keep_free = keep;
  endtask

  // Report one test
  task automatic finish_test(string name, int errors_at_start);
    if (errors == errors_at_start) begin
      passed++;
      $display("[%0d] PASS %s", cycle, name);
    end else begin
      failed++;
      $display("[%0d] FAIL %s (%0d errors)", cycle, name, errors - errors_at_start);
    end
  endtask

  // Check the sweep, the slots and rows written then read back
  task automatic test_rows();
    int errors_at_start = errors;
    int reads_at_start;
    $display("[%0d] test rows", cycle);
    reset_dut();
    reads_at_start = row_reads;
    set_rates(30, 0, 60, 80, 0);
    traffic(400);
    set_rates(0, 0, 100, 0, 0);
    traffic(200);
    $display("[%0d] rows: %0d read back", cycle, row_reads - reads_at_start);
    if (row_reads - reads_at_start < 100) begin
      error("too few row reads");
    end
    return_all();
    finish_test("rows", errors_at_start);
  endtask

  // Present all three splice ports in one cycle
  task automatic test_three_ports();
    int errors_at_start = errors;
    $display("[%0d] test three_ports", cycle);
    reset_dut();
    for (int round = 0; round < 20; round++) begin
      set_rates(100, 0, 0, 0, 0);
      while (closed.size() < 3) begin
        traffic_cycle();
      end
      set_rates(0, 100, 0, 0, 0);
      traffic_cycle();
      if (splice_valid != 3'b111) begin
        error("three splices not presented together");
      end
      traffic(6);
      if (splice_valid != '0) begin
        error("three splices not all accepted within six cycles");
      end
    end
    return_all();
    finish_test("three_ports", errors_at_start);
  endtask

  // Pop and splice together with the free list nearly empty
  task automatic test_near_empty();
    int errors_at_start = errors;
    int pops_at_start;
    $display("[%0d] test near_empty", cycle);
    reset_dut();
    set_rates(100, 0, 0, 0, 0);
    while (free_list.size() > 4) begin
      traffic_cycle();
    end
    pops_at_start = pops;
    for (int keep = 0; keep < 4; keep++) begin
      set_rates(100, 60, 40, 20, keep);
      traffic(3000);
    end
    $display("[%0d] near empty: %0d pops, %0d splices", cycle, pops - pops_at_start,
             splices_accepted);
    return_all();
    finish_test("near_empty", errors_at_start);
  endtask

  // Read next-cell pointers in read slots while the free list pops
  task automatic test_link_reads();
    int errors_at_start = errors;
    int reads_at_start = link_reads;
    $display("[%0d] test link_reads", cycle);
    reset_dut();
    set_rates(90, 20, 100, 30, 0);
    traffic(4000);
    $display("[%0d] link reads: %0d checked", cycle, link_reads - reads_at_start);
    if (link_reads - reads_at_start < 500) begin
      error("too few link reads");
    end
    return_all();
    finish_test("link_reads", errors_at_start);
  endtask

  // Hand out every cell, return them all, and do it again
  task automatic test_drain_refill();
    int errors_at_start = errors;
    $display("[%0d] test drain_refill", cycle);
    reset_dut();
    for (int round = 0; round < 2; round++) begin
      set_rates(100, 0, 0, 0, 0);
      while (handed_out.size() < N) begin
        traffic_cycle();
        if (total_cycles > CYCLE_LIMIT - 10) begin
          break;
        end
      end
      repeat (4) traffic_cycle();
      if (alloc_valid || (free_cells != '0)) begin
        error("cells still offered after a full drain");
      end
      $display("[%0d] drained round %0d", cycle, round);
      return_all();
    end
    finish_test("drain_refill", errors_at_start);
  endtask

  // Mixed traffic from a random state
  task automatic test_random();
    int errors_at_start = errors;
    $display("[%0d] test random", cycle);
    reset_dut();
    for (int phase = 0; phase < 20; phase++) begin
      set_rates($urandom_range(20, 100), (phase % 2 == 0) ? $urandom_range(3) : $urandom_range(
                20, 60), $urandom_range(100), $urandom_range(100), $urandom_range(3));
      traffic(2000);
      $display("[%0d] random phase %0d: %0d free, %0d pops, %0d splices", cycle, phase,
               free_list.size(), pops, splices_accepted);
    end
    return_all();
    finish_test("random", errors_at_start);
  endtask

  // Reset with pops, splices and reads in flight
  task automatic test_reset_in_traffic();
    int errors_at_start = errors;
    $display("[%0d] test reset_in_traffic", cycle);
    reset_dut();
    set_rates(80, 30, 80, 80, 0);
    traffic(500);
    reset_dut();
    traffic(2000);
    return_all();
    finish_test("reset_in_traffic", errors_at_start);
  endtask

  initial begin
    int unsigned seed;
    errors = 0;
    passed = 0;
    failed = 0;
    cycle = 0;
    total_cycles = 0;
    pops = 0;
    splices_accepted = 0;
    link_reads = 0;
    row_reads = 0;
    splice_ready_seen = '0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_bufmgr: %0d cells", N);
    idle_inputs();
    test_rows();
    test_three_ports();
    test_near_empty();
    test_link_reads();
    test_drain_refill();
    test_random();
    test_reset_in_traffic();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
