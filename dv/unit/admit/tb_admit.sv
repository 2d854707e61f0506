// Admission unit testbench
`timescale 1ns / 1ps

module tb_admit;

  import gk_pkg::*;

  localparam int N = NUM_CELLS;
  localparam int CYCLE_LIMIT = 4_000_000;
  localparam int RSP_LAT = 3;
  localparam int CAP_RSP_LAT = 2;
  localparam int PAUSE = 4;
  localparam int REL_DEPTH = 32;
  localparam int REL_AFULL_LEVEL = 6;
  localparam int REL_ROOM = 24;

  typedef struct {
    int flow;
    int slice;
    int ncells;
    longint due;
  } packet_t;

  typedef struct {
    longint     due;
    bit         admit;
    int         reason;
    gk_ro_cfg_t ro_cfg;
  } expect_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  gk_slice_cfg_t [NUM_SLICES-1:0] slice_cfg;
  logic [TIMEOUT_W-1:0] timeout_ticks;
  logic commit;
  logic commit_busy;
  logic init_done;
  logic adm_req_valid;
  logic adm_req_ready;
  gk_occ_t adm_req;
  logic adm_rsp_valid;
  gk_adm_rsp_t adm_rsp;
  logic [2:0] rel_valid;
  gk_occ_t rel[3];
  logic rel_afull;
  logic cap_req_valid;
  logic cap_req_ready;
  logic cap_req_write;
  logic [FLOW_W-1:0] cap_req_flow;
  logic [CELL_CNT_W-1:0] cap_req_value;
  logic cap_rsp_valid;
  logic [CELL_CNT_W-1:0] cap_rsp_value;

  gk_admit u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_o    (init_done),
      .slice_cfg_i    (slice_cfg),
      .timeout_ticks_i(timeout_ticks),
      .commit_i       (commit),
      .commit_busy_o  (commit_busy),
      .adm_req_valid_i(adm_req_valid),
      .adm_req_ready_o(adm_req_ready),
      .adm_req_i      (adm_req),
      .adm_rsp_valid_o(adm_rsp_valid),
      .adm_rsp_o      (adm_rsp),
      .eg_rel_valid_i (rel_valid[0]),
      .eg_rel_i       (rel[0]),
      .ing_rel_valid_i(rel_valid[1]),
      .ing_rel_i      (rel[1]),
      .ro_rel_valid_i (rel_valid[2]),
      .ro_rel_i       (rel[2]),
      .rel_afull_o    (rel_afull),
      .cap_req_valid_i(cap_req_valid),
      .cap_req_ready_o(cap_req_ready),
      .cap_req_write_i(cap_req_write),
      .cap_req_flow_i (cap_req_flow),
      .cap_req_value_i(cap_req_value),
      .cap_rsp_valid_o(cap_rsp_valid),
      .cap_rsp_value_o(cap_rsp_value)
  );

  always #5 clk_i = !clk_i;

  // Reference model state
  int occ[NUM_SLICES];
  int res[NUM_SLICES];
  int alpha[NUM_SLICES];
  gk_ro_cfg_t ro_cfg[NUM_SLICES];
  int flow_occ[int];
  int cap[int];
  packet_t held[$];
  expect_t expected[$];
  expect_t cap_expected[$];
  int relq_count;

  // Results of accepted requests, by accept cycle
  int decided_admit[longint];
  int decided_reason[longint];
  gk_ro_cfg_t decided_ro[longint];
  int dut_admit[longint];
  int dut_reason[longint];

  longint cycle;
  longint total_cycles;
  longint req_cycle;
  longint last_accept;
  int errors;
  int passed;
  int failed;
  int decisions;
  int admits;
  int drops_flow;
  int drops_buffer;
  int commits;
  int cap_commands;

  // Stimulus for the current cycle
  bit req_pending;
  bit cap_pending;

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Decide one request from the model state
  function automatic void model_decide(input int flow, input int slice, input int n,
                                       output bit admit, output int reason);
    int total;
    int used;
    int free_shared;
    int o;
    int r;
    int need;
    int excess;
    int scaled;
    bit fits_buffer;
    bit fits_flow;
    bit fits_slice;
    total = 0;
    used  = 0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      total += occ[s];
      used += max2(occ[s], res[s]);
    end
    free_shared = max2(0, N - used);
    fits_buffer = (n <= N - total);
    fits_flow = (flow_occ[flow] + n <= cap[flow]);
    o = occ[slice];
    r = res[slice];
    if (o + n <= r) begin
      fits_slice = 1'b1;
    end else begin
      need = o + n - max2(o, r);
      excess = max2(0, o - r);
      scaled = (alpha[slice] >= 0) ? (free_shared << alpha[slice]) : (free_shared >> -alpha[slice]);
      fits_slice = (need <= free_shared) && (excess + need <= scaled);
    end
    admit  = fits_flow && fits_buffer && fits_slice;
    reason = !fits_flow ? int'(DROP_FLOW_CAP) : !admit ? int'(DROP_BUFFER) : int'(DROP_NONE);
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < NUM_SLICES; s++) begin
      occ[s] = 0;
    end
    flow_occ.delete();
    cap.delete();
    held.delete();
    expected.delete();
    cap_expected.delete();
    relq_count  = 0;
    last_accept = -10;
    decided_admit.delete();
    decided_reason.delete();
    dut_admit.delete();
    dut_reason.delete();
  endfunction

  function automatic int model_total();
    int total = 0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      total += occ[s];
    end
    return total;
  endfunction

  function automatic void error(string text);
    errors++;
    if (errors < 30) begin
      $display("[%0d] ERROR %s", cycle, text);
    end
  endfunction

  // Watch every cycle at mid-cycle, after the drivers have settled
  always @(negedge clk_i) begin
    int pushes;
    bit popped;
    #2;
    if (!rst_ni) begin
      cycle = 0;
    end else begin
      // Check admission responses
      if ((expected.size() != 0) && (expected[0].due == cycle)) begin
        if (!adm_rsp_valid) begin
          error("missing admission response");
        end else begin
          if ((adm_rsp.admit !== expected[0].admit) || (int'(adm_rsp.reason) != expected[0].reason)) begin
            error($sformatf(
                  "response admit %0d reason %0d, model admit %0d reason %0d",
                  adm_rsp.admit,
                  adm_rsp.reason,
                  expected[0].admit,
                  expected[0].reason
                  ));
          end
          if (adm_rsp.ro_cfg !== expected[0].ro_cfg) begin
            error($sformatf("response carries reordering settings %p, in force at the request %p",
                            adm_rsp.ro_cfg, expected[0].ro_cfg));
          end
          dut_admit[cycle-RSP_LAT]  = int'(adm_rsp.admit);
          dut_reason[cycle-RSP_LAT] = int'(adm_rsp.reason);
        end
        void'(expected.pop_front());
      end else if (adm_rsp_valid) begin
        error("unexpected admission response");
      end

      // Check cap responses
      if ((cap_expected.size() != 0) && (cap_expected[0].due == cycle)) begin
        if (!cap_rsp_valid) begin
          error("missing cap response");
        end else if (int'(cap_rsp_value) != cap_expected[0].reason) begin
          error($sformatf("cap response %0d, model %0d", cap_rsp_value, cap_expected[0].reason));
        end
        void'(cap_expected.pop_front());
      end else if (cap_rsp_valid) begin
        error("unexpected cap response");
      end

      // Decide an accepted request before this cycle's releases apply
      if (adm_req_valid && adm_req_ready) begin
        bit admit;
        int reason;
        expect_t item;
        model_decide(int'(adm_req.flow), int'(adm_req.slice), int'(adm_req.ncells), admit, reason);
        item.due = cycle + RSP_LAT;
        item.admit = admit;
        item.reason = reason;
        item.ro_cfg = ro_cfg[int'(adm_req.slice)];
        decided_ro[cycle] = item.ro_cfg;
        expected.push_back(item);
        decided_admit[cycle] = admit;
        decided_reason[cycle] = reason;
        last_accept = cycle;
        decisions++;
        if (admit) begin
          packet_t p;
          p.flow = int'(adm_req.flow);
          p.slice = int'(adm_req.slice);
          p.ncells = int'(adm_req.ncells);
          p.due = cycle + RSP_LAT;
          occ[p.slice] += p.ncells;
          flow_occ[p.flow] += p.ncells;
          held.push_back(p);
          admits++;
        end else if (reason == int'(DROP_FLOW_CAP)) begin
          drops_flow++;
        end else begin
          drops_buffer++;
        end
      end

      // Apply cap commands
      if (cap_req_valid && cap_req_ready) begin
        expect_t item;
        if (adm_req_valid && adm_req_ready) begin
          error("cap command accepted with an admission");
        end
        if (cap_req_write) begin
          cap[int'(cap_req_flow)] = int'(cap_req_value);
        end
        cap_commands++;
        item.due = cycle + CAP_RSP_LAT;
        item.reason = cap[int'(cap_req_flow)];
        cap_expected.push_back(item);
      end

      // Apply releases after the request of the same cycle
      pushes = 0;
      for (int p = 0; p < 3; p++) begin
        if (rel_valid[p]) begin
          occ[rel[p].slice] -= int'(rel[p].ncells);
          flow_occ[int'(rel[p].flow)] -= int'(rel[p].ncells);
          if ((occ[rel[p].slice] < 0) || (flow_occ[int'(rel[p].flow)] < 0)) begin
            error("testbench released more than it holds");
          end
          pushes++;
        end
      end

      // Model the release FIFO level behind rel_afull_o
      if (rel_afull !== (relq_count >= REL_AFULL_LEVEL)) begin
        error($sformatf("rel_afull_o %0d with %0d releases queued", rel_afull, relq_count));
      end
      popped = init_done && (relq_count != 0) && !(adm_req_valid && adm_req_ready)
          && !(cap_req_valid && cap_req_ready);
      relq_count += pushes - int'(popped);
      if (relq_count > REL_DEPTH) begin
        error("release FIFO overflow in the model");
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
    adm_req_valid = 1'b0;
    adm_req = '0;
    rel_valid = '0;
    for (int p = 0; p < 3; p++) begin
      rel[p] = '0;
    end
    cap_req_valid = 1'b0;
    cap_req_write = 1'b0;
    cap_req_flow = '0;
    cap_req_value = '0;
    commit = 1'b0;
  endtask

  // Drive one configuration for every slice
  // with fresh reordering settings that the response must carry
  task automatic drive_config(int reserved[NUM_SLICES], int shift[NUM_SLICES]);
    timeout_ticks = TIMEOUT_W'($urandom_range(63));
    for (int s = 0; s < NUM_SLICES; s++) begin
      slice_cfg[s] = '0;
      slice_cfg[s].reserved = CELL_CNT_W'(reserved[s]);
      slice_cfg[s].alpha_shift = ALPHA_W'(shift[s]);
      slice_cfg[s].reorder_enable = 1'($urandom_range(1));
      slice_cfg[s].held_cap = CELL_CNT_W'($urandom_range(N));
    end
  endtask

  // Take the reordering settings into the model once they are in force
  function automatic void model_ro_cfg();
    for (int s = 0; s < NUM_SLICES; s++) begin
      ro_cfg[s].reorder_enable = slice_cfg[s].reorder_enable;
      ro_cfg[s].held_cap = slice_cfg[s].held_cap;
      ro_cfg[s].timeout_ticks = timeout_ticks;
    end
  endfunction

  // Reset with a given configuration and wait for the init sweep
  task automatic reset_dut(int reserved[NUM_SLICES], int shift[NUM_SLICES]);
    longint start;
    @(negedge clk_i);
    rst_ni = 1'b0;
    idle_inputs();
    drive_config(reserved, shift);
    model_ro_cfg();
    for (int s = 0; s < NUM_SLICES; s++) begin
      res[s]   = reserved[s];
      alpha[s] = shift[s];
    end
    model_reset();
    for (int f = 0; f < NUM_FLOWS; f++) begin
      flow_occ[f] = 0;
      cap[f] = N;
    end
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    #1;
    start = cycle;
    while (!init_done) begin
      if (adm_req_ready || cap_req_ready) begin
        error("ready during the init sweep");
      end
      @(negedge clk_i);
      #1;
      if (cycle > start + NUM_FLOWS + 10) begin
        error("init sweep did not end");
        break;
      end
    end
    if (cycle != NUM_FLOWS) begin
      error($sformatf("init_done_o rose in cycle %0d, expected %0d", cycle, NUM_FLOWS));
    end
    if (!adm_req_ready || !cap_req_ready) begin
      error("not ready in the first cycle after the init sweep");
    end
  endtask

  // Default configuration
  task automatic reset_plain();
    int reserved[NUM_SLICES];
    int shift[NUM_SLICES];
    for (int s = 0; s < NUM_SLICES; s++) begin
      reserved[s] = 0;
      shift[s] = 0;
    end
    reset_dut(reserved, shift);
  endtask

  // Present a request and wait until it is accepted, then keep the spacing
  task automatic request(int flow, int slice, int ncells, output longint accepted);
    @(negedge clk_i);
    while (cycle <= last_accept + 1) begin
      @(negedge clk_i);
    end
    adm_req_valid  = 1'b1;
    adm_req.flow   = FLOW_W'(flow);
    adm_req.slice  = SLICE_W'(slice);
    adm_req.ncells = PKT_CELLS_W'(ncells);
    #1;
    while (!adm_req_ready) begin
      @(negedge clk_i);
      #1;
    end
    accepted = cycle;
    @(negedge clk_i);
    adm_req_valid = 1'b0;
  endtask

  // Wait for the response of a request and return the design's answer
  task automatic await(longint accepted, output bit admit, output int reason);
    while (cycle <= accepted + RSP_LAT) begin
      @(negedge clk_i);
    end
    #3;
    admit  = dut_admit.exists(accepted) ? bit'(dut_admit[accepted]) : 1'b0;
    reason = dut_reason.exists(accepted) ? dut_reason[accepted] : -1;
  endtask

  // Request and check the intended outcome as well as the model
  task automatic expect_request(string what, int flow, int slice, int ncells, bit admit,
                                int reason);
    longint accepted;
    bit got_admit;
    int got_reason;
    request(flow, slice, ncells, accepted);
    await(accepted, got_admit, got_reason);
    if ((decided_admit[accepted] != admit) || (decided_reason[accepted] != reason)) begin
      error($sformatf(
            "%s: model gives admit %0d reason %0d, test intends %0d %0d",
            what,
            decided_admit[accepted],
            decided_reason[accepted],
            admit,
            reason
            ));
    end
    if ((got_admit != admit) || (got_reason != reason)) begin
      error($sformatf(
            "%s: design gives admit %0d reason %0d, intended %0d %0d",
            what,
            got_admit,
            got_reason,
            admit,
            reason
            ));
    end
  endtask

  // Fill a slice with admitted packets of one flow
  task automatic fill(int flow, int slice, int cells);
    while (cells > 0) begin
      int n = (cells > MAX_PKT_CELLS) ? MAX_PKT_CELLS : cells;
      expect_request("fill", flow, slice, n, 1'b1, int'(DROP_NONE));
      cells -= n;
    end
  endtask

  // Present one release on a port for one cycle
  task automatic release_now(int port, packet_t p);
    rel_valid[port]  = 1'b1;
    rel[port].flow   = FLOW_W'(p.flow);
    rel[port].slice  = SLICE_W'(p.slice);
    rel[port].ncells = PKT_CELLS_W'(p.ncells);
  endtask

  // Release every held packet, up to three per cycle, honouring rel_afull_o
  task automatic release_all();
    while (held.size() != 0) begin
      @(negedge clk_i);
      rel_valid = '0;
      if (!rel_afull) begin
        for (int port = 0; port < 3; port++) begin
          if ((held.size() != 0) && (held[0].due < cycle)) begin
            release_now(port, held.pop_front());
          end
        end
      end
    end
    @(negedge clk_i);
    rel_valid = '0;
    repeat (REL_DEPTH * 2) @(negedge clk_i);
  endtask

  // Write or read one cap through the window
  task automatic cap_command(bit write, int flow, int value);
    @(negedge clk_i);
    cap_req_valid = 1'b1;
    cap_req_write = write;
    cap_req_flow  = FLOW_W'(flow);
    cap_req_value = CELL_CNT_W'(value);
    #1;
    while (!cap_req_ready) begin
      @(negedge clk_i);
      #1;
    end
    @(negedge clk_i);
    cap_req_valid = 1'b0;
  endtask

  // Replace the active set and check the admission pause
  task automatic commit_config(int reserved[NUM_SLICES], int shift[NUM_SLICES]);
    longint start;
    @(negedge clk_i);
    drive_config(reserved, shift);
    commit = 1'b1;
    commits++;
    start = cycle;
    #1;
    if (adm_req_ready || !commit_busy) begin
      error("ready or not busy in the commit cycle");
    end
    @(negedge clk_i);
    commit = 1'b0;
    model_ro_cfg();
    for (int s = 0; s < NUM_SLICES; s++) begin
      res[s]   = reserved[s];
      alpha[s] = shift[s];
    end
    #1;
    while (cycle < start + PAUSE) begin
      if (adm_req_ready || !commit_busy) begin
        error($sformatf("ready during the commit pause, %0d cycles after commit", cycle - start));
      end
      @(negedge clk_i);
      #1;
    end
    if (!adm_req_ready || commit_busy) begin
      error("admission still paused after the commit pause");
    end
  endtask

  // Report one test
  task automatic finish_test(string name, int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("[%0d] PASS %s", cycle, name);
    end else begin
      failed++;
      $display("[%0d] FAIL %s (%0d errors)", cycle, name, errors - errors_before);
    end
  endtask

  // Build a configuration with one value everywhere
  function automatic void fill_config(output int reserved[NUM_SLICES], output int shift[NUM_SLICES],
                                      input int r, input int k);
    for (int s = 0; s < NUM_SLICES; s++) begin
      reserved[s] = r;
      shift[s] = k;
    end
  endfunction

  // Check init values and the cap window
  task automatic test_init_and_caps();
    int start_errors = errors;
    int flow;
    int value;
    $display("[%0d] test init_and_caps", cycle);
    reset_plain();
    for (int i = 0; i < 8; i++) begin
      cap_command(1'b0, $urandom_range(NUM_FLOWS - 1), 0);
    end
    cap_command(1'b0, 0, 0);
    cap_command(1'b0, NUM_FLOWS - 1, 0);
    for (int i = 0; i < 32; i++) begin
      flow  = $urandom_range(7);
      value = $urandom_range(N);
      cap_command($urandom_range(1), flow, value);
    end

    // Write a cap and admit the same flow right after
    cap_command(1'b1, 5, 3);
    expect_request("cap 3 then 3 cells", 5, 0, 3, 1'b1, int'(DROP_NONE));
    expect_request("cap 3 full", 5, 0, 1, 1'b0, int'(DROP_FLOW_CAP));
    cap_command(1'b1, 5, 4);
    expect_request("cap raised to 4", 5, 0, 1, 1'b1, int'(DROP_NONE));

    // Meet a cap write and an admission of one flow in one cycle
    @(negedge clk_i);
    while (cycle <= last_accept + 1) begin
      @(negedge clk_i);
    end
    adm_req_valid  = 1'b1;
    adm_req.flow   = FLOW_W'(5);
    adm_req.slice  = SLICE_W'(0);
    adm_req.ncells = PKT_CELLS_W'(1);
    cap_req_valid  = 1'b1;
    cap_req_write  = 1'b1;
    cap_req_flow   = FLOW_W'(5);
    cap_req_value  = CELL_CNT_W'(10);
    #1;
    if (!adm_req_ready || cap_req_ready) begin
      error("cap window accepted alongside an admission");
    end
    @(negedge clk_i);
    adm_req_valid = 1'b0;
    #1;
    if (!cap_req_ready) begin
      error("cap window not ready the cycle after");
    end
    @(negedge clk_i);
    cap_req_valid = 1'b0;
    begin
      bit admit;
      int reason;
      await(last_accept, admit, reason);
      if (admit || (reason != int'(DROP_FLOW_CAP))) begin
        error("admission met by a cap write did not use the old cap");
      end
    end
    expect_request("new cap after collision", 5, 0, 6, 1'b1, int'(DROP_NONE));
    release_all();
    finish_test("init_and_caps", start_errors);
  endtask

  // Check every admission condition at its boundary
  task automatic test_boundaries();
    int start_errors = errors;
    int reserved[NUM_SLICES];
    int shift[NUM_SLICES];
    int s7;
    $display("[%0d] test boundaries", cycle);
    s7 = NUM_SLICES - 1;

    // Flow cap
    reset_plain();
    cap_command(1'b1, 9, 10);
    expect_request("flow 4", 9, 1, 4, 1'b1, int'(DROP_NONE));
    expect_request("flow 8", 9, 1, 4, 1'b1, int'(DROP_NONE));
    expect_request("flow 11 over cap", 9, 1, 3, 1'b0, int'(DROP_FLOW_CAP));
    expect_request("flow 10 at cap", 9, 1, 2, 1'b1, int'(DROP_NONE));
    expect_request("flow at cap plus one", 9, 1, 1, 1'b0, int'(DROP_FLOW_CAP));
    release_all();

    // Free cells in the buffer, with a reservation that would allow more
    fill_config(reserved, shift, 0, 0);
    reserved[0]  = N - 64;
    reserved[s7] = 128;
    reset_dut(reserved, shift);
    fill(1, 0, N - 64);
    fill(2, s7, 61);
    expect_request("buffer one short", 3, s7, 4, 1'b0, int'(DROP_BUFFER));
    expect_request("buffer exactly full", 3, s7, 3, 1'b1, int'(DROP_NONE));
    expect_request("buffer full", 3, s7, 1, 1'b0, int'(DROP_BUFFER));

    // Flow cap reported ahead of a full buffer
    cap_command(1'b1, 4, 0);
    expect_request("flow cap and buffer", 4, s7, 1, 1'b0, int'(DROP_FLOW_CAP));
    release_all();

    // Reservation with no shared cells
    fill_config(reserved, shift, 0, 3);
    reserved[0] = N;
    reserved[2] = 10;
    reset_dut(reserved, shift);
    fill(1, 2, 6);
    expect_request("reservation exactly", 1, 2, 4, 1'b1, int'(DROP_NONE));
    expect_request("reservation plus one", 1, 2, 1, 1'b0, int'(DROP_BUFFER));
    release_all();

    // Shared cells needed against free shared cells
    fill_config(reserved, shift, 0, 3);
    reserved[0] = N - 20;
    reset_dut(reserved, shift);
    expect_request("need 10 of 20", 1, 3, 10, 1'b1, int'(DROP_NONE));
    expect_request("need 11 of 10", 1, 3, 11, 1'b0, int'(DROP_BUFFER));
    expect_request("need 10 of 10", 1, 3, 10, 1'b1, int'(DROP_NONE));
    expect_request("need 1 of 0", 1, 3, 1, 1'b0, int'(DROP_BUFFER));
    release_all();

    // Partly reserved request takes the rest from the shared pool
    fill_config(reserved, shift, 0, 0);
    reserved[0] = N - 40;
    reserved[4] = 8;
    reset_dut(reserved, shift);
    fill(1, 4, 6);
    expect_request("reserved 2 and shared 14", 1, 4, 16, 1'b1, int'(DROP_NONE));
    release_all();
    finish_test("boundaries", start_errors);
  endtask

  // Step through alpha from 1/8 to 8 until the threshold drops a cell
  task automatic test_alpha();
    int start_errors = errors;
    int reserved[NUM_SLICES];
    int shift[NUM_SLICES];
    int slack;
    bit equal_seen;
    $display("[%0d] test alpha", cycle);
    for (int k = -3; k <= 3; k++) begin
      // Pick a slack where one admission lands exactly on alpha x free
      slack = 0;
      for (int candidate = 60; (candidate < 90) && (slack == 0); candidate++) begin
        for (int o = 0; o < candidate; o++) begin
          int free_shared = candidate - o;
          int scaled = (k >= 0) ? (free_shared << k) : (free_shared >> -k);
          if ((o + 1 == scaled) && (1 <= free_shared)) begin
            slack = candidate;
          end
        end
      end
      fill_config(reserved, shift, 0, 0);
      reserved[0] = N - slack;
      shift[5%NUM_SLICES] = k;
      reset_dut(reserved, shift);
      equal_seen = 1'b0;
      for (int o = 0; o < slack + 2; o++) begin
        longint accepted;
        bit admit;
        int reason;
        int free_shared = slack - o;
        int scaled = (k >= 0) ? (free_shared << k) : (free_shared >> -k);
        request(7, 5 % NUM_SLICES, 1, accepted);
        await(accepted, admit, reason);
        if (!admit) begin
          if (o + 1 <= scaled) begin
            error($sformatf("alpha k=%0d dropped below the threshold at %0d", k, o));
          end
          break;
        end
        if (o + 1 == scaled) begin
          equal_seen = 1'b1;
        end
      end
      if (!equal_seen) begin
        error($sformatf("alpha k=%0d never admitted at exactly alpha x free", k));
      end
      $display("[%0d] alpha k=%0d slack %0d done", cycle, k, slack);
      release_all();
    end
    finish_test("alpha", start_errors);
  endtask

  // Release one cycle start_errors, and in the same cycle as, a request
  task automatic test_release_timing();
    int start_errors = errors;
    int reserved[NUM_SLICES];
    int shift[NUM_SLICES];
    $display("[%0d] test release_timing", cycle);
    for (int port = 0; port < 3; port++) begin
      for (int lead = 0; lead <= 1; lead++) begin
        for (int kind = 0; kind <= 1; kind++) begin
          packet_t p;
          longint accepted;
          bit admit;
          int reason;
          // Full flow cap, or a full reservation with no shared cells
          fill_config(reserved, shift, 0, 0);
          if (kind == 1) begin
            reserved[0] = N;
            reserved[3] = 4;
          end
          reset_dut(reserved, shift);
          if (kind == 0) begin
            cap_command(1'b1, 11, 4);
          end
          fill(11, 3, 4);
          p = held.pop_front();
          p.ncells = 1;
          held.push_back('{flow : 11, slice: 3, ncells: 3, due: p.due});

          // Line up the release with the request
          @(negedge clk_i);
          while (cycle <= last_accept + 1) begin
            @(negedge clk_i);
          end
          if (lead == 1) begin
            release_now(port, p);
            @(negedge clk_i);
            rel_valid = '0;
          end
          adm_req_valid  = 1'b1;
          adm_req.flow   = FLOW_W'(11);
          adm_req.slice  = SLICE_W'(3);
          adm_req.ncells = PKT_CELLS_W'(1);
          if (lead == 0) begin
            release_now(port, p);
          end
          #1;
          if (!adm_req_ready) begin
            error("request not ready in the release timing test");
          end
          accepted = cycle;
          @(negedge clk_i);
          adm_req_valid = 1'b0;
          rel_valid = '0;
          await(accepted, admit, reason);
          if (lead == 1 && !admit) begin
            error($sformatf("port %0d kind %0d: release one cycle earlier not seen", port, kind));
          end
          if (lead == 0 && admit) begin
            error($sformatf("port %0d kind %0d: same-cycle release was seen", port, kind));
          end
          release_all();
        end
      end
    end
    finish_test("release_timing", start_errors);
  endtask

  // One flow at full rate with its releases interleaved
  task automatic test_one_flow_full_rate();
    int start_errors = errors;
    int admits_before;
    int flow_drops_before;
    $display("[%0d] test one_flow_full_rate", cycle);
    reset_plain();
    cap_command(1'b1, 21, 40);
    admits_before = admits;
    flow_drops_before = drops_flow;
    for (int i = 0; i < 3000; i++) begin
      @(negedge clk_i);
      rel_valid = '0;
      adm_req_valid = 1'b0;
      for (int port = 0; port < 3; port++) begin
        if ((held.size() > 0) && (held[0].due < cycle) && ($urandom_range(
                99
            ) < 15) && !rel_afull) begin
          release_now(port, held.pop_front());
        end
      end
      if ((cycle > last_accept + 1) && adm_req_ready) begin
        adm_req_valid  = 1'b1;
        adm_req.flow   = FLOW_W'(21);
        adm_req.slice  = SLICE_W'(2);
        adm_req.ncells = PKT_CELLS_W'($urandom_range(1, 6));
      end
    end
    @(negedge clk_i);
    adm_req_valid = 1'b0;
    rel_valid = '0;
    repeat (8) @(negedge clk_i);
    $display("[%0d] one flow: %0d admitted, %0d flow-cap drops", cycle, admits - admits_before,
             drops_flow - flow_drops_before);
    if ((admits - admits_before < 200) || (drops_flow - flow_drops_before < 50)) begin
      error("one-flow run did not reach the cap often enough");
    end
    release_all();
    finish_test("one_flow_full_rate", start_errors);
  endtask

  // A commit between two requests of one slice: the first keeps the old reordering settings,
  // the one held in the pause gets the new ones
  task automatic test_commit_boundary();
    int start_errors = errors;
    int reserved[NUM_SLICES];
    int shift[NUM_SLICES];
    longint first;
    longint second;
    longint commit_cycle;
    gk_ro_cfg_t old_cfg;
    $display("[%0d] test commit_boundary", cycle);
    reset_plain();
    for (int s = 0; s < NUM_SLICES; s++) begin
      reserved[s] = 0;
      shift[s] = 0;
    end
    for (int round = 0; round < 8; round++) begin
      old_cfg = ro_cfg[1];
      request(round, 1, 1, first);

      // Commit in the cycle after the request was accepted, then hold the next one in the pause
      drive_config(reserved, shift);
      slice_cfg[1].reorder_enable = !old_cfg.reorder_enable;
      slice_cfg[1].held_cap = CELL_CNT_W'((int'(old_cfg.held_cap) + 1) % (N + 1));
      timeout_ticks = old_cfg.timeout_ticks + TIMEOUT_W'(1);
      commit = 1'b1;
      commits++;
      commit_cycle = cycle;
      @(negedge clk_i);
      commit = 1'b0;
      model_ro_cfg();
      adm_req_valid = 1'b1;
      adm_req.flow = FLOW_W'(round);
      adm_req.slice = SLICE_W'(1);
      adm_req.ncells = PKT_CELLS_W'(1);
      #1;
      while (!adm_req_ready) begin
        @(negedge clk_i);
        #1;
      end
      second = cycle;
      @(negedge clk_i);
      adm_req_valid = 1'b0;
      if (second != commit_cycle + PAUSE) begin
        error($sformatf("request waiting in the pause accepted %0d cycles after the commit",
                        second - commit_cycle));
      end
      if (decided_ro[first] != old_cfg || decided_ro[second] == old_cfg) begin
        error("boundary requests not split by the commit in the model");
      end
      repeat (RSP_LAT + 2) @(negedge clk_i);
    end
    release_all();
    finish_test("commit_boundary", start_errors);
  endtask

  // Back-to-back admissions of one flow up to its cap
  task automatic test_back_to_back();
    int start_errors = errors;
    $display("[%0d] test back_to_back", cycle);
    reset_plain();
    cap_command(1'b1, 30, 12);
    for (int i = 0; i < 4; i++) begin
      expect_request("back to back", 30, 1, 3, 1'b1, int'(DROP_NONE));
    end
    expect_request("back to back at cap", 30, 1, 1, 1'b0, int'(DROP_FLOW_CAP));
    release_all();
    expect_request("back to back after release", 30, 1, 12, 1'b1, int'(DROP_NONE));
    release_all();
    finish_test("back_to_back", start_errors);
  endtask

  // Raise a reservation while the shared pool is full
  task automatic test_commit_full_pool();
    int start_errors = errors;
    int reserved[NUM_SLICES];
    int shift[NUM_SLICES];
    int s7;
    $display("[%0d] test commit_full_pool", cycle);
    s7 = NUM_SLICES - 1;
    fill_config(reserved, shift, 0, 3);
    reserved[s7] = 64;
    reset_dut(reserved, shift);
    for (int s = 0; s < NUM_SLICES - 1; s++) begin
      int k = 0;
      bit admit = 1'b1;
      int reason;
      while (admit && (k < N)) begin
        longint accepted;
        request(100 + s, s, MAX_PKT_CELLS, accepted);
        await(accepted, admit, reason);
        k++;
      end
    end
    $display("[%0d] pool filled, %0d cells held", cycle, model_total());
    reserved[s7] = 192;
    commit_config(reserved, shift);

    // Take the cells that exist, then meet the reservation without cells
    begin
      bit admit = 1'b1;
      int reason;
      int got = 0;
      while (admit) begin
        longint accepted;
        request(50, s7, MAX_PKT_CELLS, accepted);
        await(accepted, admit, reason);
        if (admit) begin
          got += MAX_PKT_CELLS;
        end
      end
      $display("[%0d] raised reservation gave %0d cells, then reason %0d", cycle, got, reason);
      if ((reason != int'(DROP_BUFFER)) || (got + MAX_PKT_CELLS > 192)) begin
        error("raised reservation was not limited by the free cells");
      end
    end
    // Free shared cells and see the raised reservation become usable
    while ((model_total() > N - 150) && (held.size() != 0)) begin
      @(negedge clk_i);
      rel_valid = '0;
      release_now(0, held.pop_front());
      @(negedge clk_i);
      rel_valid = '0;
    end
    repeat (4) @(negedge clk_i);
    for (int i = 0; i < 2; i++) begin
      expect_request("raised reservation usable", 50, s7, MAX_PKT_CELLS, 1'b1, int'(DROP_NONE));
    end
    release_all();
    finish_test("commit_full_pool", start_errors);
  endtask

  // Keep releasing for REL_ROOM more after rel_afull_o rises
  task automatic test_release_burst();
    int errors_at_start = errors;
    int late;
    bit seen;
    $display("[%0d] test release_burst", cycle);
    reset_plain();
    for (int i = 0; i < 40; i++) begin
      fill(40 + i, i % NUM_SLICES, 2);
    end
    repeat (4) @(negedge clk_i);
    late = 0;
    seen = 1'b0;
    while ((held.size() != 0) && (late < REL_ROOM)) begin
      @(negedge clk_i);
      rel_valid = '0;
      if (rel_afull) begin
        seen = 1'b1;
      end
      for (int port = 0; port < 3; port++) begin
        if ((held.size() != 0) && (late < REL_ROOM)) begin
          release_now(port, held.pop_front());
          if (seen) begin
            late++;
          end
        end
      end
    end
    @(negedge clk_i);
    rel_valid = '0;
    if (!seen || (late != REL_ROOM)) begin
      error($sformatf("release burst: afull seen %0d, %0d releases after it", seen, late));
    end
    release_all();
    expect_request("after release burst", 40, 0, MAX_PKT_CELLS, 1'b1, int'(DROP_NONE));
    release_all();
    finish_test("release_burst", errors_at_start);
  endtask

  // Random traffic, releases, cap writes and commits
  task automatic test_random(int requests);
    int start_errors = errors;
    int reserved[NUM_SLICES];
    int shift[NUM_SLICES];
    int count = 0;
    int flows = 12;
    int release_rate = 5;
    int reported = 0;
    $display("[%0d] test random", cycle);
    for (int s = 0; s < NUM_SLICES; s++) begin
      reserved[s] = $urandom_range(N / NUM_SLICES);
      shift[s] = $urandom_range(6) - 3;
    end
    reset_dut(reserved, shift);
    for (int f = 0; f < flows; f++) begin
      cap_command(1'b1, f, $urandom_range(N / 4, N / 32));
    end
    while (count < requests) begin
      @(negedge clk_i);
      rel_valid = '0;
      adm_req_valid = 1'b0;
      cap_req_valid = 1'b0;
      for (int port = 0; port < 3; port++) begin
        if ((held.size() > 0) && ($urandom_range(99) < release_rate) && !rel_afull) begin
          int pick = $urandom_range(held.size() - 1);
          if (held[pick].due < cycle) begin
            release_now(port, held[pick]);
            held.delete(pick);
          end
        end
      end
      if ((cycle > last_accept + 1) && adm_req_ready && ($urandom_range(99) < 70)) begin
        adm_req_valid  = 1'b1;
        adm_req.flow   = FLOW_W'($urandom_range(flows - 1));
        adm_req.slice  = SLICE_W'($urandom_range(NUM_SLICES - 1));
        adm_req.ncells = PKT_CELLS_W'($urandom_range(1, MAX_PKT_CELLS));
        count++;
      end
      if ($urandom_range(99) < 2) begin
        cap_req_valid = 1'b1;
        cap_req_write = $urandom_range(1);
        cap_req_flow  = FLOW_W'($urandom_range(flows - 1));
        cap_req_value = CELL_CNT_W'($urandom_range(N / 4));
        #1;
        while (!cap_req_ready) begin
          @(negedge clk_i);
          adm_req_valid = 1'b0;
          rel_valid = '0;
          #1;
        end
      end
      if ($urandom_range(999) < 2) begin
        @(negedge clk_i);
        adm_req_valid = 1'b0;
        cap_req_valid = 1'b0;
        rel_valid = '0;
        for (int s = 0; s < NUM_SLICES; s++) begin
          reserved[s] = $urandom_range(N / NUM_SLICES);
          shift[s] = $urandom_range(6) - 3;
        end
        commit_config(reserved, shift);
      end
      // Alternate between filling the buffer and draining it
      if ((count % 2000 == 0) && (count != reported)) begin
        reported = count;
        release_rate = (release_rate == 5) ? 40 : 5;
        $display("[%0d] random: %0d requests, %0d held cells", cycle, count, model_total());
      end
    end
    @(negedge clk_i);
    adm_req_valid = 1'b0;
    cap_req_valid = 1'b0;
    rel_valid = '0;
    release_all();
    finish_test("random", start_errors);
  endtask

  // Reset with requests, releases and cap commands in flight
  task automatic test_reset_in_traffic();
    int errors_at_start = errors;
    $display("[%0d] test reset_in_traffic", cycle);
    reset_plain();
    for (int i = 0; i < 200; i++) begin
      @(negedge clk_i);
      rel_valid = '0;
      adm_req_valid = 1'b0;
      if ((held.size() > 0) && (held[0].due < cycle) && !rel_afull) begin
        release_now(i % 3, held.pop_front());
      end
      if ((cycle > last_accept + 1) && adm_req_ready) begin
        adm_req_valid  = 1'b1;
        adm_req.flow   = FLOW_W'($urandom_range(3));
        adm_req.slice  = SLICE_W'($urandom_range(NUM_SLICES - 1));
        adm_req.ncells = PKT_CELLS_W'($urandom_range(1, MAX_PKT_CELLS));
      end
    end
    reset_plain();
    expect_request("first request after reset", 2, 1, MAX_PKT_CELLS, 1'b1, int'(DROP_NONE));
    cap_command(1'b0, 2, 0);
    release_all();
    finish_test("reset_in_traffic", errors_at_start);
  endtask

  initial begin
    int unsigned seed;
    errors = 0;
    passed = 0;
    failed = 0;
    last_accept = -10;
    cycle = 0;
    total_cycles = 0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_admit: %0d slices, %0d flows, %0d cells", NUM_SLICES, NUM_FLOWS, N);
    idle_inputs();
    test_init_and_caps();
    test_boundaries();
    test_alpha();
    test_release_timing();
    test_one_flow_full_rate();
    test_back_to_back();
    test_commit_full_pool();
    test_commit_boundary();
    test_release_burst();
    test_random(20000);
    test_reset_in_traffic();
    $display("decisions %0d, admitted %0d, flow-cap drops %0d, buffer drops %0d", decisions,
             admits, drops_flow, drops_buffer);
    $display("commits %0d, cap commands %0d", commits, cap_commands);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
