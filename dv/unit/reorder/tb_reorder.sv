// Reorder engine unit test
module tb_reorder;

  import gk_pkg::*;

  localparam int unsigned DROP_LATENCY = 80;
  localparam int unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned QUIET_FACTOR = 255;
  localparam int unsigned QUIET_TICKS = 63;
  // Hole timeout bound: a timeout sets TIMEOUT_SKIP at most 11 + 8n cycles after its tick starts
  localparam int unsigned SKIP_FIRST = 11;
  localparam int unsigned SKIP_EACH = 8;

  logic clk;
  logic rst_n;
  logic init_done;
  gk_slice_cfg_t [NUM_SLICES-1:0] slice_cfg;
  gk_global_cfg_t global_cfg;
  logic desc_valid;
  gk_desc_t desc;
  logic desc_afull;
  logic enq_valid;
  logic enq_ready;
  logic [CELL_W-1:0] enq_head;
  logic splice_valid;
  logic splice_ready;
  gk_chain_t splice;
  logic rel_valid;
  gk_occ_t rel;
  logic drop_valid;
  gk_drop_t drop;
  logic timeout_skip;
  logic [gk_reorder_pkg::TICK_W-1:0] now_tick;
  logic timer_insert_valid;
  logic [CTX_W-1:0] timer_insert_ctx;
  logic [gk_reorder_pkg::BUCKET_W-1:0] timer_insert_bucket;
  logic timer_due_valid;
  logic [CTX_W-1:0] timer_due_ctx;
  logic timer_due_pop;

  gk_reorder u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .init_done_o          (init_done),
      .desc_valid_i         (desc_valid),
      .desc_i               (desc),
      .desc_afull_o         (desc_afull),
      .enq_valid_o          (enq_valid),
      .enq_ready_i          (enq_ready),
      .enq_head_o           (enq_head),
      .splice_valid_o       (splice_valid),
      .splice_ready_i       (splice_ready),
      .splice_o             (splice),
      .rel_valid_o          (rel_valid),
      .rel_o                (rel),
      .drop_valid_o         (drop_valid),
      .drop_o               (drop),
      .timeout_skip_o       (timeout_skip),
      .now_tick_i           (now_tick),
      .timer_insert_valid_o (timer_insert_valid),
      .timer_insert_ctx_o   (timer_insert_ctx),
      .timer_insert_bucket_o(timer_insert_bucket),
      .timer_due_valid_i    (timer_due_valid),
      .timer_due_ctx_i      (timer_due_ctx),
      .timer_due_pop_o      (timer_due_pop)
  );

  gk_rtimer u_rtimer (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .global_cfg_i   (global_cfg),
      .run_i          (init_done),
      .now_tick_o     (now_tick),
      .insert_valid_i (timer_insert_valid),
      .insert_ctx_i   (timer_insert_ctx),
      .insert_bucket_i(timer_insert_bucket),
      .due_valid_o    (timer_due_valid),
      .due_ctx_o      (timer_due_ctx),
      .due_pop_i      (timer_due_pop)
  );

  // Second wheel on a run mark four cycles after init_done_o, the phase of the stream open at the
  // small and mid builds, with TICK_FACTOR 1 from reset. It takes contexts only from the bench,
  // so the wheel of gk_reorder and every case keep their timing.
  localparam int unsigned OPEN_DELAY = 4;
  localparam int unsigned TICK_STARTS = 3;

  logic stream_open;
  int unsigned open_wait;
  gk_global_cfg_t open_cfg;
  logic [gk_reorder_pkg::TICK_W-1:0] open_tick;
  logic open_due_valid;
  logic [CTX_W-1:0] open_due_ctx;
  logic open_insert_valid;
  logic [CTX_W-1:0] open_insert_ctx;
  logic [gk_reorder_pkg::BUCKET_W-1:0] open_insert_bucket;
  logic open_due_pop;

  always_comb begin
    open_cfg = '0;
    open_cfg.tick_factor = TICK_FACTOR_W'(1);
  end

  gk_rtimer u_rtimer_open (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .global_cfg_i   (open_cfg),
      .run_i          (stream_open),
      .now_tick_o     (open_tick),
      .insert_valid_i (open_insert_valid),
      .insert_ctx_i   (open_insert_ctx),
      .insert_bucket_i(open_insert_bucket),
      .due_valid_o    (open_due_valid),
      .due_ctx_o      (open_due_ctx),
      .due_pop_i      (open_due_pop)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      stream_open <= 1'b0;
      open_wait = 0;
    end else if (init_done && !stream_open) begin
      open_wait++;
      if (open_wait == OPEN_DELAY) stream_open <= 1'b1;
    end
  end

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Reference model of one context
  typedef struct {
    bit synced;
    bit [SEQ_W-1:0] e;
    bit held[WINDOW];
    int handle[WINDOW];
    int cells[WINDOW];
    bit released[WINDOW];
    bit forward[WINDOW];
    int hold_slice;
  } ctx_model_t;

  typedef struct {
    longint due;
    int flow;
    int slice;
    int ncells;
    gk_drop_e reason;
    int head;
  } drop_exp_t;

  ctx_model_t ctxs[NUM_CONTEXTS];
  int held_cells[NUM_SLICES];
  int exp_enq[$];
  drop_exp_t exp_drop[$];
  int exp_splice[$];
  int free_handles[$];
  longint cycle;
  int errors;
  int passed_cases;
  int failed_cases;
  int skips_seen;
  int skips_expected;
  longint skip_cycles[$];
  int enq_seen;
  int enq_gap;
  int enq_ready_pattern;
  bit splice_random;
  longint first_enq_cycle;
  bit track_first_enq;

  // Serial helpers
  function automatic int slot_of(bit [SEQ_W-1:0] seq);
    return int'(seq) % WINDOW;
  endfunction

  function automatic void model_release(int handle);
    exp_enq.push_back(handle);
  endfunction

  function automatic void model_step(int c);
    int slot = slot_of(ctxs[c].e);
    if (ctxs[c].held[slot]) begin
      model_release(ctxs[c].handle[slot]);
      ctxs[c].held[slot] = 0;
      ctxs[c].released[slot] = 1;
      held_cells[ctxs[c].hold_slice] -= ctxs[c].cells[slot];
    end else begin
      ctxs[c].released[slot] = 0;
    end
    ctxs[c].forward[slot] = 0;
    ctxs[c].e = ctxs[c].e + 1;
  endfunction

  function automatic void model_run(int c);
    while (ctxs[c].held[slot_of(ctxs[c].e)]) model_step(c);
  endfunction

  function automatic void model_release_at_e(int c, int handle);
    int slot = slot_of(ctxs[c].e);
    model_release(handle);
    ctxs[c].released[slot] = 1;
    ctxs[c].forward[slot] = 0;
    ctxs[c].e = ctxs[c].e + 1;
    model_run(c);
  endfunction

  function automatic int model_held_count(int c);
    int n = 0;
    foreach (ctxs[c].held[i]) n += ctxs[c].held[i];
    return n;
  endfunction

  function automatic void model_flush(int c);
    while (model_held_count(c) != 0) model_step(c);
    ctxs[c].synced = 0;
  endfunction

  // Classify one descriptor, returns 1 when it is dropped
  function automatic void model_classify(gk_desc_t d, longint arrival);
    int c = int'(d.ctx);
    int slot = slot_of(d.seq);
    bit [SEQ_W-1:0] offset;
    bit cap_fail;
    bit enabled = d.ro_cfg.reorder_enable;
    drop_exp_t drop_item;
    drop_item = '{
        due: arrival + DROP_LATENCY,
        flow : int'(d.flow),
        slice: int'(d.slice),
        ncells: int'(d.ncells),
        reason: DROP_DUPLICATE,
        head: int'(d.head)
    };
    if (!d.reorder_en) begin
      model_release(int'(d.head));
      return;
    end
    if (!enabled || !d.has_seq) begin
      model_flush(c);
      model_release(int'(d.head));
      return;
    end
    if (!ctxs[c].synced) begin
      ctxs[c].synced = 1;
      ctxs[c].e = d.seq;
      foreach (ctxs[c].held[i]) begin
        ctxs[c].held[i] = 0;
        ctxs[c].released[i] = 0;
        ctxs[c].forward[i] = 1;
      end
      model_release_at_e(c, int'(d.head));
      return;
    end
    offset = d.seq - ctxs[c].e;
    cap_fail = (held_cells[d.slice] + int'(d.ncells) > int'(d.ro_cfg.held_cap)) ||
               (model_held_count(c) != 0 && ctxs[c].hold_slice != int'(d.slice));
    if (offset == 0 || offset < WINDOW) begin
      if (ctxs[c].held[slot]) begin
        drop_item.reason = DROP_DUPLICATE;
        exp_drop.push_back(drop_item);
        exp_splice.push_back(int'(d.head));
        return;
      end
      if (offset == 0) begin
        model_release_at_e(c, int'(d.head));
        return;
      end
    end else if (offset < 16'h8000) begin
      bit [SEQ_W-1:0] target = d.seq - (WINDOW - 1);
      while (ctxs[c].e != target) model_step(c);
      model_run(c);
      if (ctxs[c].e == d.seq) begin
        model_release_at_e(c, int'(d.head));
        return;
      end
    end else begin
      int behind = 65536 - int'(offset);
      if (behind <= WINDOW && ctxs[c].released[slot]) begin
        drop_item.reason = DROP_DUPLICATE;
      end else if (behind <= WINDOW && ctxs[c].forward[slot]) begin
        model_release(int'(d.head));
        ctxs[c].released[slot] = 1;
        ctxs[c].forward[slot]  = 0;
        return;
      end else begin
        drop_item.reason = DROP_LATE;
      end
      exp_drop.push_back(drop_item);
      exp_splice.push_back(int'(d.head));
      return;
    end
    // Hold, or advance to the packet at the cap
    if (cap_fail) begin
      while (ctxs[c].e != d.seq) model_step(c);
      model_release_at_e(c, int'(d.head));
    end else begin
      ctxs[c].held[slot]   = 1;
      ctxs[c].handle[slot] = int'(d.head);
      ctxs[c].cells[slot]  = int'(d.ncells);
      ctxs[c].hold_slice   = int'(d.slice);
      held_cells[d.slice] += int'(d.ncells);
    end
  endfunction

  // Timeout: skip to the first held number, release the run
  function automatic void model_timeout(int c);
    if (model_held_count(c) == 0) return;
    while (!ctxs[c].held[slot_of(ctxs[c].e)]) model_step(c);
    model_run(c);
    skips_expected++;
  endfunction

  // Check helpers
  task automatic check(bit cond, string what);
    if (!cond) begin
      errors++;
      $display("[%0d] ERROR: %s", cycle, what);
    end
  endtask

  // Tick models, from the Hole timeout and Timing rules of the specification
  longint bench_origin;
  int unsigned bench_phase;
  int unsigned bench_periods;
  int unsigned bench_ticks;
  longint open_origin;
  longint open_starts[$];
  longint tick_start_cycle[int unsigned];
  int unsigned tick_errors;
  longint tick_checks;

  function automatic void tick_error(string what);
    tick_errors++;
    if (tick_errors <= 5) $display("[%0d] ERROR: %s", cycle, what);
  endfunction

  // Bench wheel: 256-cycle periods from its first run cycle, and a tick ends with the period
  // that brings it to TICK_FACTOR periods, taken in that period's last cycle
  function automatic void bench_tick_step();
    int unsigned factor;
    if (bench_origin < 0 && init_done) bench_origin = cycle;
    if (now_tick != gk_reorder_pkg::TICK_W'(bench_ticks))
      tick_error($sformatf("bench wheel at tick %0d, expected %0d", now_tick,
                           gk_reorder_pkg::TICK_W'(bench_ticks)));
    if (bench_origin < 0) return;
    if (bench_phase == 255) begin
      factor = (global_cfg.tick_factor == 0) ? 1 : int'(global_cfg.tick_factor);
      bench_phase = 0;
      bench_periods++;
      if (bench_periods >= factor) begin
        bench_periods = 0;
        bench_ticks++;
        tick_start_cycle[bench_ticks] = cycle + 1;
      end
    end else begin
      bench_phase++;
    end
  endfunction

  // Open wheel: tick k starts in cycle t0 + 256 k, t0 being the first cycle of its run mark
  function automatic void open_tick_step();
    longint expected;
    if (open_origin < 0 && stream_open) open_origin = cycle;
    expected = (open_origin < 0) ? 0 : (cycle - open_origin) / 256;
    if (open_tick != gk_reorder_pkg::TICK_W'(expected))
      tick_error($sformatf("open wheel at tick %0d, expected %0d", open_tick,
                           gk_reorder_pkg::TICK_W'(expected)));
    if (open_origin >= 0 && open_starts.size() < TICK_STARTS &&
        open_tick == gk_reorder_pkg::TICK_W'(open_starts.size() + 1))
      open_starts.push_back(cycle);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      bench_origin = -1;
      bench_phase = 0;
      bench_periods = 0;
      bench_ticks = 0;
      open_origin = -1;
      open_starts.delete();
      tick_start_cycle.delete();
    end else begin
      bench_tick_step();
      open_tick_step();
      tick_checks++;
    end
  end

  // Cycle count and output monitors
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (cycle > WATCHDOG_CYCLES) begin
        $display("[%0d] ERROR: watchdog expired", cycle);
        $display("%0d passed, %0d failed", passed_cases, failed_cases + 1);
        $finish;
      end
      if (enq_valid && enq_ready) begin
        enq_seen++;
        if (track_first_enq) begin
          first_enq_cycle = cycle;
          track_first_enq = 0;
        end
        if (exp_enq.size() == 0) begin
          check(0, $sformatf("unexpected enqueue of handle %0d", enq_head));
        end else begin
          int expected;
          expected = exp_enq.pop_front();
          check(int'(enq_head) == expected, $sformatf(
                "enqueue handle %0d, expected %0d", enq_head, expected));
          free_handles.push_back(int'(enq_head));
        end
      end
      if (rel_valid) begin
        if (exp_drop.size() == 0) begin
          check(0, "unexpected occupancy release");
        end else begin
          drop_exp_t item;
          item = exp_drop.pop_front();
          check(cycle == item.due, $sformatf("release at %0d, expected at %0d", cycle, item.due));
          check(
              int'(rel.flow) == item.flow && int'(rel.slice) == item.slice &&
                int'(rel.ncells) == item.ncells,
              "occupancy release fields");
          check(drop_valid && drop.reason == item.reason && int'(drop.slice) == item.slice,
                $sformatf("drop event %s, expected %s", drop.reason.name(), item.reason.name()));
        end
      end
      check(rel_valid == drop_valid, "drop event without occupancy release");
      if (splice_valid && splice_ready) begin
        if (exp_splice.size() == 0) begin
          check(0, "unexpected splice");
        end else begin
          int expected;
          expected = exp_splice.pop_front();
          check(int'(splice.head) == expected, $sformatf(
                "splice head %0d, expected %0d", splice.head, expected));
          free_handles.push_back(int'(splice.head));
        end
      end
      if (timeout_skip) begin
        skips_seen++;
        skip_cycles.push_back(cycle);
      end
    end
  end

  // Queue-manager pace: one handle every second cycle, with optional stalls
  always @(posedge clk) begin
    if (!rst_n) begin
      enq_ready <= 1'b0;
      enq_gap <= 0;
      splice_ready <= 1'b0;
    end else begin
      if (enq_ready && enq_valid) begin
        enq_ready <= 1'b0;
      end else begin
        enq_ready <= (enq_ready_pattern == 0) ? 1'b1 : ($urandom_range(0, 99) >= enq_ready_pattern);
      end
      splice_ready <= splice_random ? ($urandom_range(0, 3) != 0) : 1'b1;
    end
  end

  // Descriptor driver: the model classifies each descriptor in the cycle the design takes it
  gk_desc_t send_q[$];
  int unsigned popped_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_valid <= 1'b0;
      popped_count = 0;
    end else begin
      if (desc_valid) begin
        model_classify(desc, cycle);
      end
      if (send_q.size() != 0 && !desc_afull) begin
        desc <= send_q.pop_front();
        desc_valid <= 1'b1;
        popped_count = popped_count + 1;
      end else begin
        desc_valid <= 1'b0;
      end
    end
  end

  // Settings as admission would attach them to the packet now
  function automatic gk_ro_cfg_t carried_cfg(int slice_index);
    gk_ro_cfg_t cfg;
    cfg.reorder_enable = slice_cfg[slice_index].reorder_enable;
    cfg.held_cap = slice_cfg[slice_index].held_cap;
    cfg.timeout_ticks = global_cfg.timeout_ticks;
    return cfg;
  endfunction

  // Queue one descriptor and wait until the design has taken it
  task automatic send(int c, int seq, bit en = 1, bit has_seq = 1, int slice_index = 0,
                      int ncells = 1, int gap = 1);
    gk_desc_t d;
    int unsigned index;
    if (free_handles.size() == 0) begin
      check(0, "testbench ran out of handles");
      return;
    end
    d = '0;
    d.head = CELL_W'(free_handles.pop_front());
    d.tail = d.head;
    d.ncells = PKT_CELLS_W'(ncells);
    d.len = LEN_W'(ncells * CELL_BYTES);
    d.flow = FLOW_W'(c);
    d.slice = SLICE_W'(slice_index);
    d.ctx = CTX_W'(c);
    d.reorder_en = en;
    d.has_seq = has_seq;
    d.seq = SEQ_W'(seq);
    d.ro_cfg = carried_cfg(slice_index);
    index = popped_count + send_q.size();
    send_q.push_back(d);
    while (popped_count <= index) @(posedge clk);
    repeat (gap - 1) @(posedge clk);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Wait until every expected output has appeared
  task automatic drain();
    int guard = 0;
    while ((exp_enq.size() != 0 || exp_drop.size() != 0 || exp_splice.size() != 0) &&
           guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    idle(DROP_LATENCY + 8);
    check(exp_enq.size() == 0, $sformatf("%0d enqueues missing", exp_enq.size()));
    check(exp_drop.size() == 0, $sformatf("%0d drops missing", exp_drop.size()));
    check(exp_splice.size() == 0, $sformatf("%0d splices missing", exp_splice.size()));
  endtask

  // Flush every context so that the next case starts clean
  task automatic flush_all();
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      if (ctxs[c].synced) send(c, 0, 1, 0, 0, 1, 2);
    end
    drain();
  endtask

  task automatic set_timer(int factor, int ticks);
    global_cfg.tick_factor   = TICK_FACTOR_W'(factor);
    global_cfg.timeout_ticks = TIMEOUT_W'(ticks);
  endtask

  task automatic begin_case(string name, output int errors_before);
    $display("[%0d] case %s", cycle, name);
    errors_before = errors;
  endtask

  task automatic end_case(string name, int errors_before);
    flush_all();
    check(skips_seen == skips_expected, $sformatf(
          "%0d timeout skips, expected %0d", skips_seen, skips_expected));
    skips_seen = 0;
    skips_expected = 0;
    if (errors == errors_before) begin
      passed_cases++;
      $display("[%0d] case %s passed", cycle, name);
    end else begin
      failed_cases++;
      $display("[%0d] case %s FAILED", cycle, name);
    end
  endtask

  // Apply timeouts once the wheel must have fired them
  task automatic wait_timeouts(int contexts[$]);
    int ticks = int'(global_cfg.timeout_ticks) + 2;
    int tick_len = 256 * ((global_cfg.tick_factor == 0) ? 1 : int'(global_cfg.tick_factor));
    bit any;
    idle(2);
    do begin
      any = 0;
      foreach (contexts[i]) begin
        if (model_held_count(contexts[i]) != 0) begin
          model_timeout(contexts[i]);
          any = 1;
        end
      end
      idle(ticks * tick_len + 64);
    end while (any);
  endtask

  // Directed cases
  task automatic case_in_order_latency();
    int eb;
    longint start;
    int off_latency;
    int on_latency;
    begin_case("in-order latency", eb);
    send(1, 500);
    drain();
    track_first_enq = 1;
    start = cycle + 1;
    send(2, 7, 0);
    drain();
    off_latency = int'(first_enq_cycle - start);
    track_first_enq = 1;
    start = cycle + 1;
    send(1, 501);
    drain();
    on_latency = int'(first_enq_cycle - start);
    $display("[%0d] in-order latency %0d cycles with reordering, %0d without", cycle, on_latency,
             off_latency);
    check(on_latency <= off_latency + 4, "in-order packet gains more than 4 cycles");
    end_case("in-order latency", eb);
  endtask

  task automatic case_displaced();
    int eb;
    int order[$];
    begin_case("displaced by up to 63", eb);
    for (int round = 0; round < 4; round++) begin
      int base = 1000 + round * 64;
      order.delete();
      for (int i = 1; i < 64; i++) order.push_back(base + i);
      order.shuffle();
      send(3, base - 1 + ((round == 0) ? 0 : 64));
      foreach (order[i]) send(3, order[i], 1, 1, 0, 1, 2);
      send(3, base, 1, 1, 0, 1, 2);
    end
    drain();
    end_case("displaced by up to 63", eb);
  endtask

  task automatic case_duplicates();
    int eb;
    begin_case("duplicates before and after release", eb);
    send(4, 10);
    send(4, 12, 1, 1, 0, 1, 2);
    send(4, 12, 1, 1, 0, 1, 2);
    send(4, 11, 1, 1, 0, 1, 2);
    send(4, 11, 1, 1, 0, 1, 2);
    send(4, 12, 1, 1, 0, 1, 2);
    send(4, 10, 1, 1, 0, 1, 2);
    send(4, 13, 1, 1, 0, 1, 2);
    send(4, 13, 1, 1, 0, 1, 2);
    drain();
    end_case("duplicates before and after release", eb);
  endtask

  task automatic case_late();
    int eb;
    begin_case("late packets", eb);
    send(5, 200);
    send(5, 202, 1, 1, 0, 1, 2);
    send(5, 300, 1, 1, 0, 1, 2);
    send(5, 201, 1, 1, 0, 1, 2);
    send(5, 150, 1, 1, 0, 1, 2);
    send(5, 236, 1, 1, 0, 1, 2);
    send(5, 237, 1, 1, 0, 1, 2);
    drain();
    end_case("late packets", eb);
  endtask

  task automatic case_jumps();
    int eb;
    begin_case("jumps beyond the window", eb);
    send(6, 100);
    send(6, 102, 1, 1, 0, 1, 2);
    send(6, 103, 1, 1, 0, 1, 2);
    send(6, 165, 1, 1, 0, 1, 2);
    send(6, 101, 1, 1, 0, 1, 2);
    send(6, 300, 1, 1, 0, 1, 2);
    send(6, 5300, 1, 1, 0, 1, 2);
    send(6, 5301 + 32766, 1, 1, 0, 1, 2);
    send(6, 5310, 1, 1, 0, 1, 2);
    for (int i = 1; i < 64; i++) send(7, 2000 + i, 1, 1, 0, 1, 2);
    send(7, 1999 + 64, 1, 1, 0, 1, 2);
    send(8, 3000);
    for (int i = 2; i < 64; i++) send(8, 3000 + i, 1, 1, 0, 1, 2);
    send(8, 3064, 1, 1, 0, 1, 2);
    drain();
    end_case("jumps beyond the window", eb);
  endtask

  // Held-cap advance, and the R3 sequence: E=100 missing, 101 and 102 held, 164 arrives
  task automatic case_held_cap();
    int eb;
    begin_case("held-cap advance", eb);
    slice_cfg[1].held_cap = CELL_CNT_W'(5);
    send(9, 99, 1, 1, 1);
    send(9, 101, 1, 1, 1, 2, 2);
    send(9, 102, 1, 1, 1, 2, 2);
    send(9, 104, 1, 1, 1, 2, 2);
    send(9, 106, 1, 1, 1, 1, 2);
    send(9, 101, 1, 1, 1, 1, 2);
    send(9, 103, 1, 1, 1, 1, 2);
    send(10, 99, 1, 1, 1);
    send(10, 101, 1, 1, 1, 1, 2);
    send(10, 102, 1, 1, 1, 1, 2);
    send(10, 164, 1, 1, 1, 1, 2);
    send(10, 101, 1, 1, 1, 1, 2);
    send(11, 5, 1, 1, 2);
    send(11, 7, 1, 1, 2, 1, 2);
    send(11, 9, 1, 1, 3, 1, 2);
    drain();
    idle(DROP_LATENCY);
    slice_cfg[1].held_cap = CELL_CNT_W'(NUM_CELLS);
    end_case("held-cap advance", eb);
  endtask

  task automatic case_flush_and_enable();
    int eb;
    begin_case("flushes and enable changes", eb);
    send(12, 40);
    send(12, 42, 1, 1, 0, 1, 2);
    send(12, 43, 1, 1, 0, 1, 2);
    send(12, 0, 1, 0, 0, 1, 2);
    send(12, 41, 1, 1, 0, 1, 2);
    send(12, 45, 1, 1, 0, 1, 2);
    send(12, 44, 0, 1, 0, 1, 2);
    idle(DROP_LATENCY);
    slice_cfg[2].reorder_enable = 1'b0;
    send(13, 10, 1, 1, 2);
    send(13, 12, 1, 1, 2, 1, 2);
    send(13, 11, 1, 1, 2, 1, 2);
    idle(DROP_LATENCY);
    slice_cfg[2].reorder_enable = 1'b1;
    send(13, 14, 1, 1, 2, 1, 2);
    send(13, 13, 1, 1, 2, 1, 2);
    send(13, 13, 1, 1, 2, 1, 2);
    send(13, 16, 1, 1, 2, 1, 2);
    send(13, 15, 1, 1, 2, 1, 2);
    drain();
    end_case("flushes and enable changes", eb);
  endtask

  // Queue descriptors back to back, each with its own settings, while the slice setting differs
  task automatic queue_with(int c, int seq, int slice_index, bit enable, int cap, int ticks);
    gk_desc_t d;
    d = '0;
    d.head = CELL_W'(free_handles.pop_front());
    d.tail = d.head;
    d.ncells = PKT_CELLS_W'(1);
    d.len = LEN_W'(CELL_BYTES);
    d.flow = FLOW_W'(c);
    d.slice = SLICE_W'(slice_index);
    d.ctx = CTX_W'(c);
    d.reorder_en = 1'b1;
    d.has_seq = 1'b1;
    d.seq = SEQ_W'(seq);
    d.ro_cfg.reorder_enable = enable;
    d.ro_cfg.held_cap = CELL_CNT_W'(cap);
    d.ro_cfg.timeout_ticks = TIMEOUT_W'(ticks);
    send_q.push_back(d);
  endtask

  task automatic case_carried_settings();
    int eb;
    int target;
    begin_case("settings carried by each packet", eb);
    slice_cfg[4].reorder_enable = 1'b0;
    slice_cfg[4].held_cap = CELL_CNT_W'(0);
    slice_cfg[5].held_cap = CELL_CNT_W'(0);

    // A packet with reordering off flushes, so the repeated 12 syncs instead of a duplicate
    queue_with(40, 10, 4, 1, NUM_CELLS, QUIET_TICKS);
    queue_with(40, 12, 4, 1, NUM_CELLS, QUIET_TICKS);
    queue_with(40, 13, 4, 0, NUM_CELLS, QUIET_TICKS);
    queue_with(40, 12, 4, 1, NUM_CELLS, QUIET_TICKS);
    queue_with(40, 14, 4, 1, NUM_CELLS, QUIET_TICKS);
    queue_with(40, 16, 4, 1, NUM_CELLS, QUIET_TICKS);
    queue_with(40, 15, 4, 1, NUM_CELLS, QUIET_TICKS);

    // A carried cap of 0 advances past the hole, so 51 is late, and a cap of 1 holds one cell
    queue_with(43, 50, 5, 1, NUM_CELLS, QUIET_TICKS);
    queue_with(43, 52, 5, 1, 0, QUIET_TICKS);
    queue_with(43, 51, 5, 1, NUM_CELLS, QUIET_TICKS);
    queue_with(43, 54, 5, 1, 1, QUIET_TICKS);
    queue_with(43, 56, 5, 1, 1, QUIET_TICKS);
    queue_with(43, 55, 5, 1, 1, QUIET_TICKS);
    target = popped_count + send_q.size();
    while (popped_count < target) @(posedge clk);
    slice_cfg[4].reorder_enable = 1'b1;
    slice_cfg[4].held_cap = CELL_CNT_W'(NUM_CELLS);
    slice_cfg[5].held_cap = CELL_CNT_W'(NUM_CELLS);
    drain();
    end_case("settings carried by each packet", eb);
  endtask

  // The context keeps the timeout of the packet that armed it, also when a timeout re-arms it
  task automatic case_carried_timeout();
    int eb;
    int target;
    longint armed_at;
    begin_case("timeout carried by the arming packet", eb);
    set_timer(1, QUIET_TICKS);
    queue_with(41, 100, 0, 1, NUM_CELLS, 2);
    queue_with(41, 102, 0, 1, NUM_CELLS, 2);
    queue_with(42, 100, 0, 1, NUM_CELLS, 40);
    queue_with(42, 102, 0, 1, NUM_CELLS, 40);
    queue_with(41, 104, 0, 1, NUM_CELLS, 40);
    target = popped_count + send_q.size();
    while (popped_count < target) @(posedge clk);
    idle(2);
    armed_at = cycle;
    skip_cycles.delete();
    model_timeout(41);
    model_timeout(41);
    idle(8 * 256);
    check(skips_seen == 2, $sformatf("%0d timeout skips %0d cycles after arming, expected 2",
                                     skips_seen, cycle - armed_at));
    check(exp_enq.size() == 0, $sformatf("%0d releases of context 41 missing", exp_enq.size()));
    // Re-armed by its timeout, the context waits its kept 2 ticks again, not 1 or 41
    if (skip_cycles.size() == 2) begin
      check((skip_cycles[1] - skip_cycles[0] > 2 * 256) &&
                (skip_cycles[1] - skip_cycles[0] < 3 * 256 + 64),
            $sformatf("second timeout %0d cycles after the first, expected 2 to 3 ticks",
                      skip_cycles[1] - skip_cycles[0]));
    end
    model_timeout(42);
    idle(30 * 256);
    check(skips_seen == 2, "context 42 timed out before its own timeout of 40 ticks");
    idle(14 * 256);
    check(skips_seen == 3, "context 42 did not time out after its own timeout of 40 ticks");
    drain();
    set_timer(QUIET_FACTOR, QUIET_TICKS);
    end_case("timeout carried by the arming packet", eb);
  endtask

  task automatic case_wrap();
    int eb;
    begin_case("sequence wrap inside a window", eb);
    send(14, 65530);
    send(14, 2, 1, 1, 0, 1, 2);
    send(14, 65535, 1, 1, 0, 1, 2);
    send(14, 0, 1, 1, 0, 1, 2);
    send(14, 65532, 1, 1, 0, 1, 2);
    send(14, 65531, 1, 1, 0, 1, 2);
    send(14, 65533, 1, 1, 0, 1, 2);
    send(14, 65534, 1, 1, 0, 1, 2);
    send(14, 1, 1, 1, 0, 1, 2);
    send(14, 65535, 1, 1, 0, 1, 2);
    drain();
    end_case("sequence wrap inside a window", eb);
  endtask

  task automatic case_timeouts();
    int eb;
    int list[$];
    begin_case("timeouts", eb);
    set_timer(1, 2);
    send(15, 300);
    send(15, 303, 1, 1, 0, 1, 2);
    send(15, 304, 1, 1, 0, 1, 2);
    send(15, 307, 1, 1, 0, 1, 2);
    send(16, 50);
    send(16, 52, 1, 1, 0, 1, 2);
    list = '{15, 16};
    wait_timeouts(list);
    drain();
    send(15, 301, 1, 1, 0, 1, 2);
    send(15, 308, 1, 1, 0, 1, 2);
    drain();
    set_timer(QUIET_FACTOR, QUIET_TICKS);
    end_case("timeouts", eb);
  endtask

  // A packet exactly 64 ahead in the cycle of the context's timeout, swept across the tick edge
  task automatic case_timeout_collision();
    int eb;
    int tick_len;
    int list[$];
    longint edge_cycle;
    begin_case("64 ahead at the timeout", eb);
    set_timer(1, 1);
    tick_len = 256;
    for (int offset = -6; offset <= 8; offset++) begin
      int c = 17 + (offset + 6) % 8;
      send(c, 100);
      send(c, 102, 1, 1, 0, 1, 2);
      // Arm in one tick, then aim the arrival at the edge where the deadline falls
      edge_cycle = u_dut_tick_edge(2);
      while (cycle < edge_cycle + offset - 1) @(posedge clk);
      send(c, 165);
      list = '{c};
      wait_timeouts(list);
      drain();
      send(c, 0, 1, 0);
      drain();
      skips_seen = 0;
      skips_expected = 0;
    end
    set_timer(QUIET_FACTOR, QUIET_TICKS);
    end_case("64 ahead at the timeout", eb);
  endtask

  // Cycle of the n-th tick edge from now, from the tick length and the init time
  longint init_cycle;
  function automatic longint u_dut_tick_edge(int ahead);
    longint tick_len = 256 * ((global_cfg.tick_factor == 0) ? 1 : longint'(global_cfg.tick_factor));
    longint since = cycle - init_cycle;
    return init_cycle + (since / tick_len + ahead) * tick_len;
  endfunction

  task automatic case_back_to_back();
    int eb;
    begin_case("back-to-back arrivals on one context", eb);
    send(25, 102);
    send(25, 104, 1, 1, 0, 1, 1);
    send(25, 103, 1, 1, 0, 1, 1);
    send(25, 103, 1, 1, 0, 1, 2);
    send(25, 106, 1, 1, 0, 1, 1);
    send(25, 105, 1, 1, 0, 1, 1);
    send(25, 107, 1, 1, 0, 1, 2);
    send(25, 200, 1, 1, 0, 1, 1);
    send(25, 137, 1, 1, 0, 1, 1);
    send(25, 201, 1, 1, 0, 1, 2);
    drain();
    end_case("back-to-back arrivals on one context", eb);
  endtask

  task automatic case_bursts();
    int eb;
    begin_case("bursts of 64-handle releases", eb);
    enq_ready_pattern = 0;
    for (int c = 26; c < 30; c++) begin
      send(c, 1000 * c);
      for (int i = 2; i < 65; i++) send(c, 1000 * c + i, 1, 1, 0, 1, 2);
    end
    for (int c = 26; c < 30; c++) send(c, 1000 * c + 1, 1, 1, 0, 1, 2);
    drain();
    end_case("bursts of 64-handle releases", eb);
  endtask

  // Wait for the next tick of the bench wheel
  task automatic next_tick(output int unsigned tick);
    int unsigned from = bench_ticks;
    while (bench_ticks == from) @(posedge clk);
    tick = bench_ticks;
  endtask

  // Arm contexts one after the other, each with a hole behind its first number
  task automatic arm_holes(int first, int count);
    for (int c = first; c < first + count; c++) begin
      send(c, 100 + c);
      send(c, 102 + c);
    end
  endtask

  // Check each TIMEOUT_SKIP, in wheel order, against the start of its tick. An entry counts as
  // ahead while its own skip had not been seen when that tick started.
  task automatic check_skip_times(longint edges[$], string what);
    longint worst = -1;
    longint worst_at = 0;
    check(skip_cycles.size() == edges.size(), $sformatf(
          "%s: %0d timeout skips, expected %0d", what, skip_cycles.size(), edges.size()));
    for (int i = 0; i < edges.size() && i < skip_cycles.size(); i++) begin
      int ahead = 0;
      longint late;
      for (int j = 0; j < i; j++) begin
        if (skip_cycles[j] >= edges[i]) ahead++;
      end
      late = skip_cycles[i] - edges[i] - longint'(SKIP_EACH) * ahead;
      check(skip_cycles[i] >= edges[i], $sformatf(
            "%s: timeout %0d at cycle %0d, before its tick started at %0d", what, i,
            skip_cycles[i], edges[i]));
      check(late <= longint'(SKIP_FIRST), $sformatf(
            "%s: timeout %0d at cycle %0d, %0d cycles after its tick with %0d ahead, bound %0d",
            what, i, skip_cycles[i], skip_cycles[i] - edges[i], ahead,
            SKIP_FIRST + SKIP_EACH * ahead));
      if (late > worst) begin
        worst = late;
        worst_at = i;
      end
    end
    $display("[%0d] %s: %0d timeouts, worst at %0d + %0d n cycles after the tick (timeout %0d)",
             cycle, what, skip_cycles.size(), worst, SKIP_EACH, worst_at);
  endtask

  // Wait for the skips or until the bound has passed
  task automatic wait_skips(int count, longint limit);
    while (skip_cycles.size() < count && cycle <= limit) @(posedge clk);
  endtask

  // A long due list spans two tick edges while the buckets of those ticks hold contexts too
  task automatic case_due_buckets_behind();
    int eb;
    int unsigned armed_tick;
    int unsigned tick;
    int batch = (NUM_CONTEXTS - 18 < 320) ? NUM_CONTEXTS - 18 : 320;
    int total = batch + 18;
    longint edges[$];
    longint limit;
    begin_case("due buckets behind a long due list", eb);
    skip_cycles.delete();
    set_timer(8, 3);
    next_tick(armed_tick);
    arm_holes(0, batch);
    idle(40);
    check(bench_ticks == armed_tick, $sformatf("%0d contexts armed over more than one tick",
                                               batch));
    set_timer(1, 3);
    for (int group = 0; group < 3; group++) begin
      next_tick(tick);
      arm_holes(batch + 6 * group, 6);
    end
    idle(2);
    $display("[%0d] %0d contexts armed in tick %0d, then 6 in each of the next three", cycle,
             batch, armed_tick);
    for (int c = 0; c < total; c++) model_timeout(c);
    limit = tick_start_cycle[armed_tick+1] + 6 * 256 + SKIP_FIRST + SKIP_EACH * total + 256;
    wait_skips(total, limit);
    for (int c = 0; c < total; c++) begin
      int unsigned due_tick = armed_tick + 4 + ((c < batch) ? 0 : (c - batch) / 6 + 1);
      edges.push_back(tick_start_cycle.exists(due_tick) ? tick_start_cycle[due_tick] : limit);
    end
    check_skip_times(edges, "due buckets behind");
    for (int group = 0; group < 3 && skip_cycles.size() == total; group++) begin
      int first = batch + 6 * group;
      $display("[%0d] tick %0d: first of its 6 timeouts %0d cycles after the tick started", cycle,
               armed_tick + 5 + group, skip_cycles[first] - edges[first]);
    end
    drain();
    set_timer(QUIET_FACTOR, QUIET_TICKS);
    end_case("due buckets behind a long due list", eb);
  endtask

  // Arrivals keep the input FIFO busy, so each timer event waits for three of them
  task automatic case_timer_between_arrivals();
    int eb;
    int unsigned armed_tick;
    int count = (NUM_CONTEXTS > 40) ? 32 : NUM_CONTEXTS / 2;
    int filler = NUM_CONTEXTS - 1;
    longint edge_cycle;
    longint edges[$];
    begin_case("timer events between arrivals", eb);
    skip_cycles.delete();
    set_timer(1, 2);
    send(filler, 1000);
    next_tick(armed_tick);
    arm_holes(0, count);
    idle(40);
    check(bench_ticks == armed_tick, "contexts armed over more than one tick");
    for (int c = 0; c < count; c++) model_timeout(c);

    // Late packets from just before the edge, which the engine drops without a release
    edge_cycle = tick_start_cycle[armed_tick] + 3 * 256;
    while (cycle < edge_cycle - 24) @(posedge clk);
    for (int n = 0; n < 3 * count + 24; n++) begin
      queue_with(filler, 800, 0, 1, NUM_CELLS, 2);
    end
    wait_skips(count, edge_cycle + SKIP_FIRST + SKIP_EACH * count + 256);
    for (int c = 0; c < count; c++) edges.push_back(edge_cycle);
    check(tick_start_cycle.exists(armed_tick + 3) && tick_start_cycle[armed_tick+3] == edge_cycle,
          "timeout tick did not start 768 cycles after the arming tick");
    check_skip_times(edges, "between arrivals");
    drain();
    set_timer(QUIET_FACTOR, QUIET_TICKS);
    end_case("timer events between arrivals", eb);
  endtask

  // Murphi traces replayed at full width
  task automatic case_model_traces();
    int eb;
    int list[$];
    begin_case("model counterexamples", eb);
    set_timer(1, 2);
    send(30, 13);
    send(30, 13 + 1 + 32767, 1, 1, 0, 1, 2);
    list = '{30};
    wait_timeouts(list);
    drain();
    send(31, 0);
    send(31, 0, 1, 1, 0, 1, 1);
    send(32, 0);
    send(32, 65, 1, 1, 0, 1, 1);
    send(32, 1, 1, 1, 0, 1, 1);
    drain();
    set_timer(QUIET_FACTOR, QUIET_TICKS);
    end_case("model counterexamples", eb);
  endtask

  task automatic case_random(int ops, int seed_offset);
    int eb;
    int base[8];
    begin_case($sformatf("random traffic %0d", seed_offset), eb);
    enq_ready_pattern = 40;
    splice_random = 1;
    foreach (base[i]) base[i] = $urandom_range(0, 65535);
    for (int n = 0; n < ops; n++) begin
      int c = $urandom_range(0, 7) + 33;
      int kind = $urandom_range(0, 99);
      int seq;
      int slice_index = (c % 3);
      if (kind < 70) begin
        seq = base[c-33] + $urandom_range(0, 40);
        if ($urandom_range(0, 3) == 0) base[c-33] += $urandom_range(1, 8);
      end else if (kind < 80) begin
        seq = base[c-33] + $urandom_range(60, 200);
      end else if (kind < 90) begin
        seq = base[c-33] - $urandom_range(1, 100);
      end else if (kind < 93) begin
        seq = base[c-33] + $urandom_range(0, 65535);
      end else begin
        seq = base[c-33];
      end
      if (kind == 97) begin
        idle(DROP_LATENCY);
        slice_cfg[slice_index].reorder_enable = !slice_cfg[slice_index].reorder_enable;
      end
      send(c, seq & 16'hffff, (kind != 98), (kind != 99), slice_index, $urandom_range(1, 6),
           $urandom_range(1, 3));
    end
    idle(DROP_LATENCY);
    for (int s = 0; s < NUM_SLICES; s++) slice_cfg[s].reorder_enable = 1'b1;
    drain();
    enq_ready_pattern = 0;
    splice_random = 0;
    end_case($sformatf("random traffic %0d", seed_offset), eb);
  endtask

  // Both wheels against their tick models, and the first three tick starts of the open wheel
  task automatic case_first_ticks();
    int eb;
    begin_case("first tick periods from the run start", eb);
    check(bench_origin >= 0 && open_origin >= 0, "a wheel never started");
    check(open_origin - bench_origin == OPEN_DELAY, $sformatf(
          "run mark %0d cycles after init_done_o, expected %0d", open_origin - bench_origin,
          OPEN_DELAY));
    $display("[%0d] bench wheel from cycle %0d reached tick %0d, open wheel from cycle %0d", cycle,
             bench_origin, bench_ticks, open_origin);
    check(open_starts.size() == TICK_STARTS, $sformatf("open wheel reached %0d of %0d ticks",
                                                      open_starts.size(), TICK_STARTS));
    foreach (open_starts[k]) begin
      $display("[%0d] open wheel tick %0d starts %0d cycles after its run mark rose", cycle, k + 1,
               open_starts[k] - open_origin);
      check(open_starts[k] == open_origin + 256 * (k + 1), $sformatf(
            "tick %0d starts %0d cycles after the run mark, expected %0d", k + 1,
            open_starts[k] - open_origin, 256 * (k + 1)));
    end
    check(bench_ticks > TICK_STARTS, $sformatf("bench wheel reached only %0d ticks", bench_ticks));
    check(tick_errors == 0, $sformatf("%0d tick mismatches in %0d cycles", tick_errors, tick_checks));
    end_case("first tick periods from the run start", eb);
  endtask

  // Insert into the bucket of the running tick in its first cycle, on the open wheel. The
  // context is due in that tick, so it must come due before the next tick starts.
  task automatic case_insert_after_edge();
    int eb;
    int tick_len = 256;
    begin_case("insert into the running tick's bucket after its edge", eb);
    for (int round = 0; round < 3; round++) begin
      logic [gk_reorder_pkg::TICK_W-1:0] start_tick;
      longint insert_cycle;
      int ctx = 3 + round;
      int wait_cycles;

      // Wait for the first cycle of a new tick, sampled between clock edges
      start_tick = open_tick;
      while (open_tick == start_tick) @(negedge clk);
      insert_cycle = cycle;
      open_insert_valid = 1'b1;
      open_insert_ctx = CTX_W'(ctx);
      open_insert_bucket = gk_reorder_pkg::BUCKET_W'(open_tick);
      @(negedge clk);
      open_insert_valid = 1'b0;

      // Expect it due within the tick, then pop it
      wait_cycles = 0;
      while (!open_due_valid && wait_cycles < tick_len) begin
        @(posedge clk);
        wait_cycles++;
      end
      check(open_due_valid && (int'(open_due_ctx) == ctx), $sformatf(
            "context %0d inserted in the first cycle of tick %0d (cycle %0d) not due within the tick",
            ctx, open_tick, insert_cycle));
      if (open_due_valid) begin
        $display("[%0d] context %0d due %0d cycles after its insert", cycle, open_due_ctx,
                 cycle - insert_cycle);
        open_due_pop <= 1'b1;
        @(posedge clk);
        open_due_pop <= 1'b0;
      end
      idle(4);
      check(!open_due_valid, "open wheel holds a second due context");
    end
    end_case("insert into the running tick's bucket after its edge", eb);
  endtask

  // Arm contexts with two holes each, so a timeout arms the context again
  task automatic arm_two_holes(int first, int count);
    for (int c = first; c < first + count; c++) begin
      send(c, 100 + c);
      send(c, 102 + c);
      send(c, 104 + c);
    end
  endtask

  // Insert one context into the open wheel, in the cycle after the next falling edge
  task automatic open_insert(int ctx, int bucket);
    @(negedge clk);
    open_insert_valid = 1'b1;
    open_insert_ctx = CTX_W'(ctx);
    open_insert_bucket = gk_reorder_pkg::BUCKET_W'(bucket);
    @(negedge clk);
    open_insert_valid = 1'b0;
  endtask

  // Pop the open wheel's due contexts for a number of cycles, or until enough were taken
  task automatic open_pop(int count, int cycles, ref int taken[$]);
    for (int i = 0; i < cycles && taken.size() < count; i++) begin
      @(negedge clk);
      open_due_pop = open_due_valid;
      if (open_due_valid) taken.push_back(int'(open_due_ctx));
    end
    @(negedge clk);
    open_due_pop = 1'b0;
  endtask

  // Place the pattern of the next case on the open wheel, with its timer events held back by the
  // bench. A context placed in C's tick for 63 ticks ahead has X's bucket index while X still
  // waits, and must not go ahead of C. It comes due in its own tick, 64 ticks after X's.
  task automatic case_insert_into_queued_wheel();
    int eb;
    int batch = 20;
    int first = 10;
    int x_ctx = first + batch;
    int c_ctx = x_ctx + 1;
    int y_ctx = c_ctx + 1;
    logic [gk_reorder_pkg::TICK_W-1:0] start_tick;
    logic [gk_reorder_pkg::TICK_W-1:0] tick;
    logic [gk_reorder_pkg::TICK_W-1:0] y_tick;
    int taken[$];
    begin_case("insert into a queued bucket on the open wheel", eb);

    // Place the batch, X and C for the next three ticks, away from a tick edge
    start_tick = open_tick;
    while (open_tick == start_tick) @(negedge clk);
    tick = open_tick;
    idle(10);
    for (int c = first; c < first + batch; c++) open_insert(c, int'(tick) + 1);
    open_insert(x_ctx, int'(tick) + 2);
    open_insert(c_ctx, int'(tick) + 3);

    // In C's tick, with nothing popped yet, place Y for 63 ticks ahead
    while (open_tick != gk_reorder_pkg::TICK_W'(tick + 3)) @(negedge clk);
    idle(10);
    open_insert(y_ctx, int'(tick) + 3 + 63);
    $display("[%0d] %0d contexts for tick %0d, X and C for the next two, Y placed in tick %0d",
             cycle, batch, gk_reorder_pkg::TICK_W'(tick + 1), open_tick);

    // Check that every entry ahead of C was placed before C's tick started
    open_pop(batch + 2, 4 * (batch + 4), taken);
    check(taken.size() == batch + 2, $sformatf("%0d of %0d contexts came due", taken.size(),
                                               batch + 2));
    foreach (taken[i]) begin
      int expected = (i < batch) ? first + i : (i == batch) ? x_ctx : c_ctx;
      check(taken[i] == expected, $sformatf("due context %0d is %0d, expected %0d", i, taken[i],
                                            expected));
      if (taken[i] == c_ctx) begin
        $display("[%0d] C came due after %0d entries, with %0d placed before its tick", cycle, i,
                 batch + 1);
      end
    end

    // Check that Y comes due in its own tick
    taken.delete();
    y_tick = gk_reorder_pkg::TICK_W'(tick + 2 + 64);
    while (!open_due_valid && open_tick != y_tick) @(negedge clk);
    check(!open_due_valid, $sformatf("context %0d due in tick %0d, before its own", open_due_ctx,
                                     open_tick));
    while (!open_due_valid && open_tick != gk_reorder_pkg::TICK_W'(y_tick + 1)) @(negedge clk);
    check(open_tick == y_tick, $sformatf("Y not due in tick %0d", y_tick));
    open_pop(1, 8, taken);
    check(taken.size() == 1 && taken[0] == y_ctx, "Y is not the context due in its tick");
    if (taken.size() == 1) begin
      $display("[%0d] context %0d due in tick %0d", cycle, taken[0], open_tick);
    end
    idle(4);
    check(!open_due_valid, "open wheel holds a further due context");
    end_case("insert into a queued bucket on the open wheel", eb);
  endtask

  // A long due list keeps the bucket of context X queued into the tick of context C. The timeouts
  // in C's tick arm their contexts again for 63 ticks ahead, which is X's bucket index, so they
  // must start a new list rather than join X's ahead of C.
  task automatic case_insert_into_queued();
    int eb;
    int unsigned armed_tick;
    int unsigned tick;
    int batch = (NUM_CONTEXTS - 4 < 150) ? NUM_CONTEXTS - 4 : 150;
    int x_ctx = batch;
    int c_ctx = batch + 1;
    int filler = NUM_CONTEXTS - 1;
    int ahead;
    int rearmed;
    longint first_edge;
    longint c_edge;
    longint edges[$];
    begin_case("insert into a queued bucket ahead of a waiting one", eb);

    // Let the wheel come round once, so no flushed context of an earlier case is still on it
    set_timer(1, 62);
    for (int i = 0; i < 66; i++) next_tick(tick);
    skip_cycles.delete();
    send(filler, 1000);
    set_timer(8, 62);
    next_tick(armed_tick);
    arm_two_holes(0, batch);
    idle(40);
    check(bench_ticks == armed_tick, $sformatf("%0d contexts armed over more than one tick",
                                               batch));
    set_timer(1, 62);
    next_tick(tick);
    arm_two_holes(x_ctx, 1);
    next_tick(tick);
    arm_two_holes(c_ctx, 1);
    $display("[%0d] %0d contexts armed in tick %0d, X in tick %0d and C in tick %0d", cycle, batch,
             armed_tick, armed_tick + 1, armed_tick + 2);
    for (int c = 0; c < batch + 2; c++) model_timeout(c);

    // Keep the input FIFO busy with late packets from just before the first timeouts
    first_edge = tick_start_cycle[armed_tick+1] + 62 * 256;
    c_edge = first_edge + 2 * 256;
    while (cycle < first_edge - 24) @(posedge clk);
    for (int n = 0; n < 3 * (batch + 2) + 24; n++) begin
      queue_with(filler, 800, 0, 1, NUM_CELLS, 62);
    end
    wait_skips(batch + 2, c_edge + SKIP_FIRST + SKIP_EACH * (batch + 2) + 256);
    check(tick_start_cycle.exists(armed_tick + 65) && tick_start_cycle[armed_tick+65] == c_edge,
          "C's tick did not start 64 ticks after X's arming tick");
    for (int c = 0; c < batch; c++) edges.push_back(first_edge);
    edges.push_back(first_edge + 256);
    edges.push_back(c_edge);

    // Report how much of the case the build reaches
    ahead = 0;
    rearmed = 0;
    for (int i = 0; i < batch + 1 && i < skip_cycles.size(); i++) begin
      if (skip_cycles[i] >= c_edge) ahead++;
      if (i < batch && skip_cycles[i] >= c_edge) rearmed++;
    end
    $display("[%0d] %0d entries ahead of C when its tick started, %0d of the batch time out later",
             cycle, ahead, rearmed);
    if (skip_cycles.size() == batch + 2) begin
      $display("[%0d] TIMEOUT_SKIP of C %0d cycles after its tick started, bound %0d", cycle,
               skip_cycles[batch+1] - c_edge, SKIP_FIRST + SKIP_EACH * ahead);
    end
    check_skip_times(edges, "insert into a queued bucket");
    drain();
    set_timer(QUIET_FACTOR, QUIET_TICKS);
    end_case("insert into a queued bucket ahead of a waiting one", eb);
  endtask

  // Count inserts into the running tick's bucket in the last cycle of that tick
  int edge_bucket_inserts;

  always @(negedge clk) begin
    if (rst_n && timer_insert_valid && u_rtimer.tick_end &&
        timer_insert_bucket == gk_reorder_pkg::BUCKET_W'(now_tick))
      edge_bucket_inserts++;
  end

  // Arm one context with TIMEOUT_TICKS 63 near each of a run of tick edges, from 12 cycles before
  // to 4 after. An arming decided in the cycle before an edge inserts into the running tick's
  // bucket in the edge cycle, for 64 ticks ahead.
  task automatic case_edge_arming_63();
    int eb;
    int first = 40;
    int count = 17;
    int unsigned tick;
    longint edges[$];
    longint late;
    begin_case("arming for 64 ticks ahead across a tick edge", eb);
    set_timer(1, 63);
    for (int i = 0; i < 66; i++) next_tick(tick);
    for (int c = first; c < first + count; c++) send(c, 500 + c);
    edge_bucket_inserts = 0;
    skip_cycles.delete();

    // Send each holding packet at its offset from the next edge
    for (int c = first; c < first + count; c++) begin
      next_tick(tick);
      edges.push_back(tick_start_cycle[tick] + 256);
      while (cycle < edges[$] + (c - first) - 12) @(posedge clk);
      send(c, 502 + c, 1, 1, 0, 1, 1);
    end
    idle(40);
    $display("[%0d] %0d inserts into the running tick's bucket in the cycle of its edge", cycle,
             edge_bucket_inserts);
    check(edge_bucket_inserts != 0, "no arming inserted in the cycle of a tick edge");

    // Expect each timeout 64 ticks after the tick of its arming
    for (int c = first; c < first + count; c++) model_timeout(c);
    wait_skips(count, edges[$] + 65 * 256);
    check(skip_cycles.size() == count, $sformatf("%0d of %0d timeouts", skip_cycles.size(),
                                                 count));
    foreach (skip_cycles[i]) begin
      late = skip_cycles[i] - (edges[i] + 63 * 256);
      check(late >= 0 && late <= 256 + SKIP_FIRST, $sformatf(
            "timeout %0d at cycle %0d, %0d cycles from 63 ticks after its arming edge", i,
            skip_cycles[i], late));
    end
    drain();
    set_timer(QUIET_FACTOR, QUIET_TICKS);
    end_case("arming for 64 ticks ahead across a tick edge", eb);
  endtask

  initial begin
    int handle_count;
    open_insert_valid = 1'b0;
    open_insert_ctx = '0;
    open_insert_bucket = '0;
    open_due_pop = 1'b0;
    errors = 0;
    tick_errors = 0;
    tick_checks = 0;
    passed_cases = 0;
    failed_cases = 0;
    skips_seen = 0;
    skips_expected = 0;
    enq_ready_pattern = 0;
    splice_random = 0;
    track_first_enq = 0;
    desc = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      slice_cfg[s] = '0;
      slice_cfg[s].reorder_enable = 1'b1;
      slice_cfg[s].held_cap = CELL_CNT_W'(NUM_CELLS);
      held_cells[s] = 0;
    end
    global_cfg = '0;
    set_timer(QUIET_FACTOR, QUIET_TICKS);
    foreach (ctxs[c]) begin
      ctxs[c].synced = 0;
      foreach (ctxs[c].held[i]) ctxs[c].held[i] = 0;
    end
    handle_count = NUM_CELLS;
    for (int h = 0; h < handle_count; h++) free_handles.push_back(h);
    free_handles.shuffle();

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    $display("[%0d] waiting for init", cycle);
    while (!init_done) @(posedge clk);
    init_cycle = cycle;
    $display("[%0d] init done", cycle);

    case_in_order_latency();
    case_due_buckets_behind();
    case_timer_between_arrivals();
    case_displaced();
    case_duplicates();
    case_late();
    case_jumps();
    case_held_cap();
    case_flush_and_enable();
    case_wrap();
    case_carried_settings();
    case_carried_timeout();
    case_back_to_back();
    case_bursts();
    case_timeouts();
    case_timeout_collision();
    case_model_traces();
    case_random(3000, 1);
    case_random(3000, 2);
    case_first_ticks();
    case_insert_after_edge();
    case_insert_into_queued_wheel();
    case_insert_into_queued();
    case_edge_arming_63();

    $display("%0d passed, %0d failed", passed_cases, failed_cases);
    $finish;
  end

endmodule
