// Reference model self-test
module tb_model;
  import gk_pkg::*;
  import gk_txn_pkg::*;
  import gk_model_pkg::*;

  int unsigned passed;
  int unsigned failed;
  int unsigned next_id;
  longint clock;

  gk_ref_model model;
  gk_scoreboard sb;

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  // Build a GTP-U over IPv4 packet of len bytes
  function automatic gk_packet make_pkt(int unsigned flow, int unsigned slice, int unsigned len,
                                        bit seq_valid = 0, int unsigned seq = 0,
                                        int unsigned ctx = 0, bit reorder = 0);
    gk_packet p;
    int unsigned ip_len;
    int unsigned udp_len;
    int unsigned gtp_len;
    int unsigned beats;
    p = new();
    p.id = next_id++;
    p.flow = flow;
    p.slice = slice;
    p.cls = 2;
    p.ctx = ctx;
    p.reorder_en = reorder;
    p.length = len;
    for (int unsigned i = 0; i < len; i++) p.data.push_back(8'(i * 7 + p.id));
    ip_len = len - 14;
    udp_len = ip_len - 20;
    gtp_len = udp_len - 16;

    // Ethernet
    p.data[12] = 8'h08;
    p.data[13] = 8'h00;
    // IPv4, no options, UDP
    p.data[14] = 8'h45;
    p.data[16] = 8'(ip_len >> 8);
    p.data[17] = 8'(ip_len);
    p.data[20] = 8'h00;
    p.data[21] = 8'h00;
    p.data[23] = 8'd17;
    // UDP to port 2152
    p.data[36] = 8'(GTPU_PORT >> 8);
    p.data[37] = 8'(GTPU_PORT);
    p.data[38] = 8'(udp_len >> 8);
    p.data[39] = 8'(udp_len);
    // GTPv1-U G-PDU, with the sequence flag when asked
    p.data[42] = seq_valid ? 8'h32 : 8'h30;
    p.data[43] = 8'hff;
    p.data[44] = 8'(gtp_len >> 8);
    p.data[45] = 8'(gtp_len);
    p.data[50] = 8'(seq >> 8);
    p.data[51] = 8'(seq);
    p.has_seq = seq_valid;
    p.seq = seq;

    beats = (len + BEAT_BYTES - 1) / BEAT_BYTES;
    for (int unsigned b = 0; b < beats; b++) begin
      int unsigned n;
      n = (b == beats - 1) ? len - b * BEAT_BYTES : BEAT_BYTES;
      p.keep.push_back(KEEP_W'((65'd1 << n) - 1));
    end
    return p;
  endfunction

  // Stamp the ingress cycles of a packet starting at clock
  function automatic void stamp_in(gk_packet p);
    int unsigned beats;
    beats = p.keep.size();
    p.first_cycle = clock;
    p.decision_cycle = beats > 1 ? clock + 1 : clock;
    p.last_cycle = clock + beats - 1;
    clock = p.last_cycle + 2;
  endfunction

  function automatic void send_in(gk_packet p);
    stamp_in(p);
    sb.on_ingress(p);
  endfunction

  // Egress copy of an ingress packet starting at cycle
  function automatic gk_packet egress_copy(gk_packet p, longint start);
    gk_packet e;
    e = new();
    e.data = p.data;
    e.flow = p.flow;
    e.slice = p.slice;
    e.cls = p.cls;
    e.length = p.length;
    e.id = p.id;
    e.first_cycle = start;
    e.valid_cycle = start;
    e.last_cycle = start + p.keep.size() - 1;
    return e;
  endfunction

  function automatic void give_credits(int unsigned amount);
    gk_credit_txn c;
    c = new();
    c.units = amount;
    c.cycle = 0;
    sb.on_credit(c);
  endfunction

  function automatic gk_apb_txn apb_write(int unsigned addr, int unsigned data, bit err = 0);
    gk_apb_txn t;
    t = new();
    t.write = 1'b1;
    t.addr = addr;
    t.wdata = data;
    t.strb = 4'hf;
    t.slverr = err;
    t.cycle = clock;
    clock += 2;
    sb.on_apb(t);
    return t;
  endfunction

  function automatic void apb_read(int unsigned addr, int unsigned data, bit err = 0);
    gk_apb_txn t;
    t = new();
    t.write = 1'b0;
    t.addr = addr;
    t.rdata = data;
    t.slverr = err;
    t.cycle = clock;
    clock += 4;
    sb.on_apb(t);
  endfunction

  // Fresh model and scoreboard
  function automatic void fresh();
    model = new();
    sb = new(model);
    clock = 0;
    sb.on_reset(0);
    give_credits(255);
    repeat (256) give_credits(255);
  endfunction

  function automatic bit same_list(int unsigned got[$], int unsigned want[$]);
    if (got.size() != want.size()) return 1'b0;
    foreach (got[i]) if (got[i] != want[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int unsigned count_drops(gk_drop_e reason);
    int unsigned n;
    n = 0;
    foreach (sb.dropped[i]) if (sb.dropped[i].drop == reason) n++;
    return n;
  endfunction

  // Header and length drops
  task automatic test_parse();
    gk_packet p;
    gk_packet late_keep;
    gk_packet late_long;
    int unsigned admitted_late;
    int unsigned admitted_early;
    $display("test_parse");
    fresh();
    admitted_late = 0;
    admitted_early = 0;
    p = make_pkt(1, 0, 200);
    send_in(p);
    p = make_pkt(1, 0, 200);
    p.data[13] = 8'h01;
    send_in(p);
    p = make_pkt(1, 0, 200);
    p.data[23] = 8'd6;
    send_in(p);
    p = make_pkt(1, 0, 200);
    p.data[37] = 8'h69;
    send_in(p);
    p = make_pkt(1, 0, 200);
    p.data[42] = 8'h20;
    send_in(p);
    p = make_pkt(1, 0, 200);
    p.data[43] = 8'h01;
    send_in(p);
    p = make_pkt(1, 0, 200);
    p.length = 201;
    send_in(p);
    p = make_pkt(1, 0, 200);
    p.data[17] = 8'(186 - 8);
    send_in(p);
    p = make_pkt(1, 0, 48);
    send_in(p);
    p = make_pkt(1, 0, 200);
    p.keep[3] = 64'h0000_0000_0000_0f0f;
    send_in(p);
    late_keep = p;

    // header extent is checked before the header's own fields
    p = make_pkt(1, 0, 50);
    p.data[12] = 8'h86;
    p.data[13] = 8'hdd;
    send_in(p);
    p = make_pkt(1, 0, 50);
    p.data[42] = 8'h32;
    p.data[43] = 8'h01;
    send_in(p);

    // beat rules up to the decision beat come before admission, later ones after it
    p = make_pkt(1, 0, 200);
    p.keep[0] = {1'b0, 63'h7fff_ffff_ffff_ffff};
    send_in(p);
    p = make_pkt(1, 0, 100);
    p.keep.push_back('1);
    repeat (64) p.data.push_back(8'h55);
    send_in(p);
    p = make_pkt(1, 0, 200);
    p.keep.push_back(64'hff);
    repeat (8) p.data.push_back(8'h55);
    send_in(p);
    late_long = p;
    sb.advance(clock + 100, 1'b1);
    check(sb.flow_queue[1].size() == 1, "one good packet released");
    check(count_drops(DROP_ETH) == 1, "ethertype drop");
    check(count_drops(DROP_IP) == 1, "protocol drop");
    check(count_drops(DROP_UDP) == 1, "port drop");
    check(count_drops(DROP_GTP) == 2, "version and message type drops");
    check(count_drops(DROP_LENGTH) == 9, "length drops");
    foreach (sb.dropped[i]) begin
      if (sb.dropped[i].pkt == late_keep || sb.dropped[i].pkt == late_long) admitted_late++;
      else if (sb.dropped[i].adm_cycle != 0) admitted_early++;
    end
    check(admitted_late == 2 && admitted_early == 0,
          "only beat faults after the decision beat are admitted first");

    // indices beyond a smaller build
    if (NUM_FLOWS < 16384 && NUM_CONTEXTS < 1024) begin
      p = make_pkt(NUM_FLOWS, 0, 20);
      send_in(p);
      p = make_pkt(1, 0, 200, 1, 5, NUM_CONTEXTS, 0);
      send_in(p);
      p = make_pkt(1, 0, 200, 1, 5, NUM_CONTEXTS, 1);
      send_in(p);
      sb.advance(clock + 100, 1'b1);
      check(count_drops(DROP_TUSER) == 2, "flow and enabled context beyond the build");
      check(sb.flow_queue[1].size() == 2, "context ignored when reorder enable is clear");
    end
  endtask

  // Shared pool with alpha = 1/8 and one-cell packets
  task automatic test_alpha_threshold();
    int unsigned expect_admit;
    int unsigned extra;
    $display("test_alpha_threshold");
    fresh();
    void'(apb_write(32'h1000 + 32'h2c, 32'h5));
    void'(apb_write(32'h0014, 1));
    clock += 20;
    // occ + 1 <= (N - occ) >> 3 holds while 9 occ <= N - 8
    expect_admit = (NUM_CELLS - 8) / 9 + 1;
    extra = 5;
    for (int i = 0; i < expect_admit + extra; i++) send_in(make_pkt(2 + i % 4, 0, 100));
    sb.advance(clock + 100, 1'b1);
    check(sb.released_count == expect_admit, $sformatf("admitted %0d, expected %0d",
          sb.released_count, expect_admit));
    check(count_drops(DROP_BUFFER) == extra, "the rest dropped as BUFFER");
  endtask

  // An egress release is seen by requests from two cycles after the last beat
  task automatic test_release_timing();
    int unsigned full;
    gk_packet first;
    gk_packet x;
    gk_packet y;
    longint e;
    $display("test_release_timing");
    fresh();
    void'(apb_write(32'h1000 + 32'h2c, 32'h5));
    void'(apb_write(32'h0014, 1));
    clock += 20;
    full = (NUM_CELLS - 8) / 9 + 1;
    for (int i = 0; i < full; i++) begin
      gk_packet p;
      p = make_pkt(2 + i % 4, 0, 100);
      if (i == 0) first = p;
      send_in(p);
    end
    // the request of X comes one cycle before the release is seen, Y two cycles after
    e = clock + 200;
    x = make_pkt(40, 0, 100);
    y = make_pkt(41, 0, 100);
    clock = e - 6;
    send_in(x);
    send_in(y);
    check(x.decision_cycle + 6 == e + 1 && y.decision_cycle + 6 == e + 4, "request cycles");
    sb.on_egress(egress_copy(first, e - 1));
    sb.advance(e + 100, 1'b1);
    check(sb.flow_queue.exists(40) == 0 || sb.flow_queue[40].size() == 0, "X misses the release");
    check(sb.flow_queue.exists(41) && sb.flow_queue[41].size() == 1, "Y sees the release");
  endtask

  // A request due in the four cycles after a commit waits, and so does the next one
  task automatic test_commit_pause();
    int unsigned full;
    gk_packet first[2];
    gk_packet x;
    gk_packet y;
    longint a;
    $display("test_commit_pause");
    fresh();
    void'(apb_write(32'h1000 + 32'h2c, 32'h5));
    void'(apb_write(32'h0014, 1));
    clock += 20;
    full = (NUM_CELLS - 8) / 9 + 1;
    for (int i = 0; i < full; i++) begin
      gk_packet p;
      p = make_pkt(2 + i % 4, 0, 100);
      if (i < 2) first[i] = p;
      send_in(p);
    end

    // commit at a, paused from a + 1 to a + 4
    a = clock + 200;
    x = make_pkt(50, 0, 100);
    y = make_pkt(51, 0, 100);
    clock = a - 5;
    send_in(x);
    clock = a - 3;
    send_in(y);
    clock = a;
    void'(apb_write(32'h0014, 1));
    // X due at a + 2 waits to a + 5, Y due at a + 4 moves by the same 3 cycles to a + 7
    sb.on_egress(egress_copy(first[0], a + 1));
    sb.on_egress(egress_copy(first[1], a + 3));
    sb.advance(a + 100, 1'b1);
    check(x.decision_cycle + 6 == a + 2 && y.decision_cycle + 6 == a + 4, "due cycles");
    check(sb.flow_queue.exists(50) && sb.flow_queue[50].size() == 1,
          "X sees the release presented at a + 3");
    check(sb.flow_queue.exists(51) && sb.flow_queue[51].size() == 1,
          "Y sees the release presented at a + 5");
  endtask

  // A DUPLICATE release after a late slot is presented 80 cycles after max(tlast + 26, t + 19)
  task automatic test_late_slot_release();
    int unsigned full;
    gk_packet dup;
    gk_packet x;
    gk_packet y;
    longint a;
    $display("test_late_slot_release");
    fresh();
    void'(apb_write(32'h1000 + 32'h2c, 32'h5));
    void'(apb_write(32'h0014, 1));
    clock += 20;

    // Fill all but one admissible cell, the last one going to the sync packet of context 5
    full = (NUM_CELLS - 8) / 9 + 1;
    for (int i = 0; i < full - 2; i++) send_in(make_pkt(2 + i % 4, 0, 100));
    send_in(make_pkt(60, 0, 100, 1, 10, 5, 1));

    // The 4-beat duplicate is due at a + 1 in the pause and takes its slot at a + 5, so its
    // descriptor goes at a + 24 and its release is seen from a + 105
    a = clock + 200;
    dup = make_pkt(61, 0, 200, 1, 10, 5, 1);
    clock = a - 6;
    send_in(dup);
    clock = a;
    void'(apb_write(32'h0014, 1));
    x = make_pkt(62, 0, 100);
    y = make_pkt(63, 0, 100);
    clock = a + 97;
    send_in(x);
    send_in(y);
    sb.advance(a + 300, 1'b1);
    check(dup.decision_cycle + 6 == a + 1 && dup.last_cycle == a - 3, "duplicate timing");
    check(x.decision_cycle + 6 == a + 104 && y.decision_cycle + 6 == a + 107, "due cycles");
    check(count_drops(DROP_DUPLICATE) == 1, "the repeat of number 10 is a duplicate");
    check(!sb.flow_queue.exists(62) || sb.flow_queue[62].size() == 0,
          "X at a + 104 misses the release");
    check(sb.flow_queue.exists(63) && sb.flow_queue[63].size() == 1,
          "Y at a + 107 sees the release");
  endtask

  // Holds, releases, duplicates and late packets on one context
  task automatic test_reorder_basic();
    int unsigned seqs[$];
    int unsigned order[$];
    int unsigned want[$];
    $display("test_reorder_basic");
    fresh();
    // 99 is behind the number that synced the context, so it is forwarded once
    seqs = '{100, 102, 103, 101, 102, 99, 104, 99, 30};
    foreach (seqs[i]) send_in(make_pkt(9, 1, 120, 1, seqs[i], 5, 1));
    sb.advance(clock + 100, 1'b1);
    foreach (sb.flow_queue[9][i]) order.push_back(sb.flow_queue[9][i].seq);
    want = '{100, 101, 102, 103, 99, 104};
    check(same_list(order, want), $sformatf("release order %p", order));
    check(count_drops(DROP_DUPLICATE) == 2, "102 and 99 after their release are duplicates");
    check(count_drops(DROP_LATE) == 1, "30 is behind the released and forward maps");
  endtask

  // Sequence wrap inside the window
  task automatic test_reorder_wrap();
    int unsigned seqs[$];
    int unsigned order[$];
    int unsigned want[$];
    $display("test_reorder_wrap");
    fresh();
    seqs = '{65533, 65535, 1, 0, 65534, 2, 65535};
    foreach (seqs[i]) send_in(make_pkt(9, 1, 120, 1, seqs[i], 7, 1));
    sb.advance(clock + 100, 1'b1);
    foreach (sb.flow_queue[9][i]) order.push_back(sb.flow_queue[9][i].seq);
    want = '{65533, 65534, 65535, 0, 1, 2};
    check(same_list(order, want), $sformatf("wrap order %p", order));
    check(count_drops(DROP_DUPLICATE) == 1, "65535 after release is a duplicate");
  endtask

  // Jump of exactly 64 with held packets behind the new E
  task automatic test_reorder_jump();
    int unsigned seqs[$];
    int unsigned order[$];
    int unsigned want[$];
    $display("test_reorder_jump");
    fresh();
    // E = 100 after 99, 100 missing, 101 and 102 held, 164 is 64 ahead
    seqs = '{99, 101, 102, 164, 101, 100, 103};
    foreach (seqs[i]) send_in(make_pkt(11, 2, 120, 1, seqs[i], 9, 1));
    sb.advance(clock + 100, 1'b1);
    foreach (sb.flow_queue[11][i]) order.push_back(sb.flow_queue[11][i].seq);
    want = '{99, 101, 102, 103};
    check(same_list(order, want), $sformatf("jump order %p", order));
    check(count_drops(DROP_DUPLICATE) == 1, "retransmitted 101 is a duplicate");
    check(count_drops(DROP_LATE) == 1, "skipped 100 is late");
  endtask

  // A packet without a sequence number flushes the window and unsyncs the context
  task automatic test_reorder_flush();
    int unsigned order[$];
    int unsigned want[$];
    gk_packet p;
    $display("test_reorder_flush");
    fresh();
    send_in(make_pkt(12, 3, 120, 1, 10, 3, 1));
    send_in(make_pkt(12, 3, 120, 1, 12, 3, 1));
    send_in(make_pkt(12, 3, 120, 1, 13, 3, 1));
    send_in(make_pkt(12, 3, 120, 1, 12, 3, 1));
    p = make_pkt(12, 3, 120, 0, 500, 3, 1);
    send_in(p);
    send_in(make_pkt(12, 3, 120, 1, 11, 3, 1));
    sb.advance(clock + 100, 1'b1);
    check(sb.flow_queue[12].size() == 5 && sb.flow_queue[12][3].pkt == p,
          "flushed packets leave ahead of the unnumbered one");
    foreach (sb.flow_queue[12][i]) order.push_back(sb.flow_queue[12][i].seq);
    want = '{10, 12, 13, 500, 11};
    check(same_list(order, want), $sformatf("flush order %p", order));
    check(count_drops(DROP_DUPLICATE) == 1, "second 12 while held is a duplicate");
  endtask

  // Holding past the held-cell cap advances the window to the packet
  task automatic test_held_cap();
    int unsigned order[$];
    int unsigned want[$];
    int unsigned seqs[$];
    $display("test_held_cap");
    fresh();
    void'(apb_write(32'h1000 + 4 * 32'h80 + 32'h30, 2));
    void'(apb_write(32'h0014, 1));
    clock += 20;
    // one-cell packets: 2 and 3 fill the cap of 2, so 5 advances E past the holes 1 and 4
    seqs = '{0, 2, 3, 5, 1, 4, 6};
    foreach (seqs[i]) send_in(make_pkt(13, 4, 120, 1, seqs[i], 2, 1));
    sb.advance(clock + 100, 1'b1);
    foreach (sb.flow_queue[13][i]) order.push_back(sb.flow_queue[13][i].seq);
    want = '{0, 2, 3, 5, 6};
    check(same_list(order, want), $sformatf("held-cap order %p", order));
    check(count_drops(DROP_LATE) == 2, "skipped 1 and 4 are late");
    check(model.held_cells[4] == 0, "no cells held at the end");
  endtask

  // A hole is skipped after T ticks, a fill well inside T - 1 ticks is in order
  task automatic test_timeout();
    int unsigned order[$];
    int unsigned want[$];
    longint start;
    $display("test_timeout");
    fresh();
    void'(apb_write(32'h0048, 1));
    void'(apb_write(32'h004c, 2));
    void'(apb_write(32'h0014, 1));
    // Keep the same phase to the first tick at every build, because ticks count from the end
    // of the flow table sweep
    clock = 1000 + longint'(NUM_FLOWS) - 1024;
    start = clock;
    send_in(make_pkt(14, 5, 120, 1, 1, 20, 1));
    send_in(make_pkt(14, 5, 120, 1, 3, 20, 1));
    send_in(make_pkt(15, 5, 120, 1, 1, 21, 1));
    send_in(make_pkt(15, 5, 120, 1, 3, 21, 1));
    clock = start + 100;
    send_in(make_pkt(15, 5, 120, 1, 2, 21, 1));
    // T + 1 = 3 ticks of 256 cycles is the latest firing, the fill comes a tick after that
    clock = start + 4 * 256 + 100;
    send_in(make_pkt(14, 5, 120, 1, 2, 20, 1));
    sb.advance(clock + 100, 1'b1);
    foreach (sb.flow_queue[14][i]) order.push_back(sb.flow_queue[14][i].seq);
    want = '{1, 3};
    check(same_list(order, want), $sformatf("timeout order %p", order));
    order.delete();
    foreach (sb.flow_queue[15][i]) order.push_back(sb.flow_queue[15][i].seq);
    want = '{1, 2, 3};
    check(same_list(order, want), $sformatf("filled hole order %p", order));
    check(count_drops(DROP_LATE) == 1, "fill after the timeout is late");
    check(model.timeouts_fired == 1, "one timeout fired");
  endtask

  // A fill inside the firing window may go either way
  task automatic test_timeout_open();
    gk_packet p[4];
    longint deadline;
    $display("test_timeout_open");
    for (int fill_sent = 1; fill_sent >= 0; fill_sent--) begin
      fresh();
      clock = 1000;
      p[0] = make_pkt(16, 6, 120, 1, 1, 22, 1);
      p[1] = make_pkt(16, 6, 120, 1, 3, 22, 1);
      send_in(p[0]);
      send_in(p[1]);
      sb.advance(clock + 30, 1'b1);
      deadline = model.contexts[22].deadline;
      // the fill is classified 5 cycles after the tick edge, inside the issue window
      clock = deadline + 5 - 26 - 1;
      p[2] = make_pkt(16, 6, 120, 1, 2, 22, 1);
      send_in(p[2]);
      sb.advance(clock + 100, 1'b1);
      check(model.open_outcomes == 1, "the fill is open");
      sb.on_egress(egress_copy(p[0], clock + 100));
      if (fill_sent) sb.on_egress(egress_copy(p[2], clock + 120));
      sb.on_egress(egress_copy(p[1], clock + 140));
      sb.final_check();
      check(sb.errors == 0, fill_sent ? "open fill sent in order" : "open fill dropped");
    end
  endtask

  // A timer event with n entries ahead is issued by 8 + 8n cycles into its tick. A fill
  // classified in the cycle before that bound may still come first, and one in the bound's own
  // cycle meets a timeout that has fired.
  task automatic test_timeout_window();
    longint deadline;
    int unsigned ctx;
    int unsigned flow;
    $display("test_timeout_window");
    for (int behind = 0; behind < 2; behind++) begin
      for (int late = 0; late < 2; late++) begin
        fresh();
        clock = model.tick_origin() + 100;

        // context 24 is placed first and context 25 behind it, for the same tick
        send_in(make_pkt(18, 6, 120, 1, 1, 24, 1));
        send_in(make_pkt(18, 6, 120, 1, 3, 24, 1));
        send_in(make_pkt(19, 6, 120, 1, 1, 25, 1));
        send_in(make_pkt(19, 6, 120, 1, 3, 25, 1));
        sb.advance(clock + 30, 1'b1);
        deadline = model.contexts[24].deadline;
        check(model.contexts[25].deadline == deadline &&
              model.contexts[24].late_tick == model.contexts[24].due_tick &&
              model.contexts[25].late_tick == model.contexts[25].due_tick,
              "both contexts due in one tick, whatever their arming cycle");

        // fill the hole in the last open cycle or the one after it
        ctx = behind ? 25 : 24;
        flow = behind ? 19 : 18;
        clock = deadline + 8 + 8 * behind - 1 + late - 26 - 1;
        send_in(make_pkt(flow, 6, 120, 1, 2, ctx, 1));
        sb.advance(clock + 100, 1'b1);
        check(model.open_outcomes == (late ? 0 : 1),
              $sformatf("fill %0d cycles into the tick of entry %0d on the wheel is %s",
                        8 + 8 * behind - 1 + late, behind, late ? "late" : "open"));
        if (late) check(count_drops(DROP_LATE) == 1, "a fill after the window is late");
        check(model.timeouts_fired == 2, "both timeouts fired");
      end
    end
  endtask

  // Timer events of one tick can still wait when the next tick starts. With 40 entries due in
  // one tick of 256 cycles, the last 9 may issue past its end, so they are ahead of an entry of
  // the next tick, whose bound becomes 8 + 8 * 9 cycles.
  task automatic test_timeout_carry();
    longint arm_edge;
    longint due;
    $display("test_timeout_carry");
    for (int late = 0; late < 2; late++) begin
      fresh();
      void'(apb_write(32'h0048, 1));
      void'(apb_write(32'h004c, 1));
      void'(apb_write(32'h0014, 1));
      if (clock < model.tick_origin()) clock = model.tick_origin();
      clock += 300;

      // sync 41 contexts
      for (int unsigned c = 0; c <= 40; c++) send_in(make_pkt(30 + c, 6, 120, 1, 1, c, 1));

      // hold one packet on contexts 0 to 39 early in one tick, and on context 40 a tick later
      arm_edge = model.tick_edge_after(clock + 100, 1);
      clock = arm_edge - 24;
      for (int unsigned c = 0; c < 40; c++) send_in(make_pkt(30 + c, 6, 120, 1, 3, c, 1));
      clock = arm_edge + 256 - 24;
      send_in(make_pkt(70, 6, 120, 1, 3, 40, 1));
      sb.advance(clock + 100, 1'b1);
      due = model.contexts[40].deadline;
      check(model.contexts[0].deadline == due - 256 && model.contexts[39].deadline == due - 256 &&
            model.contexts[0].late_tick == model.contexts[0].due_tick &&
            model.contexts[39].late_tick == model.contexts[39].due_tick &&
            model.contexts[40].late_tick == model.contexts[40].due_tick,
            "40 contexts due in one tick and one in the next, whatever their arming cycle");

      // fill context 40 in the last open cycle or the one after it
      clock = due + 80 - 1 + late - 26 - 1;
      send_in(make_pkt(70, 6, 120, 1, 2, 40, 1));
      sb.advance(clock + 100, 1'b1);
      check(model.open_outcomes == (late ? 0 : 1),
            $sformatf("fill %0d cycles into the tick behind 9 waiting entries is %s", 79 + late,
                      late ? "late" : "open"));
      if (late) check(count_drops(DROP_LATE) == 1, "a fill after the window is late");
      check(model.timeouts_fired == 41, "every timeout fired");
    end
  endtask

  // A packet exactly 64 ahead meets the timeout of its context in the same cycle
  task automatic test_timeout_jump();
    int unsigned order[$];
    int unsigned want[$];
    longint deadline;
    $display("test_timeout_jump");
    fresh();
    clock = 1000;
    send_in(make_pkt(17, 7, 120, 1, 1, 23, 1));
    send_in(make_pkt(17, 7, 120, 1, 3, 23, 1));
    sb.advance(clock + 30, 1'b1);
    deadline = model.contexts[23].deadline;
    // E is 2, so 66 is 64 ahead and both orders release 3 and hold 66
    clock = deadline - 26 - 1;
    send_in(make_pkt(17, 7, 120, 1, 66, 23, 1));
    sb.advance(deadline + 100, 1'b1);
    foreach (sb.flow_queue[17][i]) order.push_back(sb.flow_queue[17][i].seq);
    want = '{1, 3};
    check(same_list(order, want), $sformatf("order at the timeout %p", order));
    check(model.open_outcomes == 0, "both orders give the same releases");
    // the hole below 66 times out later
    sb.advance(deadline + 40 * 256 * 4, 1'b1);
    order.delete();
    foreach (sb.flow_queue[17][i]) order.push_back(sb.flow_queue[17][i].seq);
    want = '{1, 3, 66};
    check(same_list(order, want), $sformatf("order after the next timeout %p", order));
  endtask

  // A packet admitted before a commit keeps its reorder enable, even when it is classified after
  task automatic test_enable_change();
    gk_packet p;
    gk_packet q;
    gk_boundary b;
    longint desc;
    int unsigned order[$];
    int unsigned want[$];
    $display("test_enable_change");
    fresh();
    clock = 1000;
    send_in(make_pkt(18, 3, 120, 1, 40, 24, 1));
    // 42 is held with reordering on, flushed and released with it off
    p = make_pkt(18, 3, 120, 1, 42, 24, 1);
    send_in(p);
    desc = p.last_cycle + 26;
    void'(apb_write(32'h1000 + 3 * 32'h80 + 32'h34, 0));
    clock = desc - 10;
    void'(apb_write(32'h0014, 1));
    sb.advance(desc + 200, 1'b1);
    check(model.open_outcomes == 0, "no open outcome across the commit");
    check(p.decision_cycle + 7 < model.history[1].effective, "42 requested before the commit");
    // a packet after the commit flushes the context and is released
    q = make_pkt(18, 3, 120, 1, 41, 24, 1);
    send_in(q);
    sb.advance(clock + 200, 1'b1);
    foreach (sb.flow_queue[18][i]) order.push_back(sb.flow_queue[18][i].seq);
    want = '{40, 42, 41};
    check(same_list(order, want), $sformatf("order after disabling %p", order));
    b = model.last_boundary();
    check(b.named && b.first_id == q.id, $sformatf("boundary packet id %0d, 41 is %0d", b.first_id,
                                                  q.id));
    check(b.witnesses.size() == 2 && b.witnesses[0].reorder && !b.witnesses[0].after &&
          b.witnesses[0].mp.pkt == p && b.witnesses[0].expect_code == 1 &&
          b.witnesses[0].other_code == 0, "42 is the reorder witness before the boundary");
    // 41 is released either way, but after 42 only when reordering is off
    check(b.witnesses[1].reorder && b.witnesses[1].after && b.witnesses[1].mp.pkt == q,
          "41 is the reorder witness after the boundary");
  endtask

  // The first packet requested after a commit takes the new alpha, the one before the old
  task automatic test_boundary_admission();
    gk_packet p;
    gk_packet early;
    gk_packet late;
    gk_boundary b;
    int unsigned full;
    $display("test_boundary_admission");
    fresh();
    // slice 0 alpha 1, fill it to just under half of the buffer with one-cell packets
    full = NUM_CELLS / 2 - 40;
    for (int unsigned i = 0; i < full; i++) send_in(make_pkt(2 + i % 4, 0, 100));
    void'(apb_write(32'h1000 + 32'h2c, 32'h5));
    early = make_pkt(60, 0, 100);
    send_in(early);
    // commit lands after the request of early and ahead of the request of late
    clock = early.decision_cycle + 8;
    void'(apb_write(32'h0014, 1));
    late = make_pkt(61, 0, 100);
    send_in(late);
    sb.advance(clock + 300, 1'b1);
    b = model.last_boundary();
    check(b.named && b.first_id == late.id, "boundary at the packet after the commit");
    check(sb.flow_queue.exists(60) && sb.flow_queue[60].size() == 1, "early admitted with alpha 1");
    check(count_drops(DROP_BUFFER) == 1, "late dropped with alpha 1/8");
    check(b.witnesses.size() > 1 && b.witnesses[$].mp.pkt == late && b.witnesses[$].after &&
          b.witnesses[$].expect_code == int'(DROP_BUFFER) && b.witnesses[$].other_code == 0,
          "late is the admission witness after the boundary");
    check(b.witnesses[$-1].mp.pkt == early && !b.witnesses[$-1].after &&
          b.witnesses[$-1].expect_code == 0 && b.witnesses[$-1].other_code == int'(DROP_BUFFER),
          "early is the last admission witness before the boundary");
    sb.check_boundaries();
    check(sb.errors > 0, "witnesses that never left are contradicted");
  endtask

  // Slots that fall due in the pause wait for its end, and the queue behind catches up
  task automatic test_pause_catch_up();
    gk_packet p[4];
    longint a;
    longint c;
    longint due[4];
    longint want[4];
    $display("test_pause_catch_up");
    fresh();
    clock = 2000;
    a = 2000 + 20;
    c = a + 1;
    due = '{c + 1, c + 3, c + 7, c + 11};
    want = '{c + 4, c + 6, c + 8, c + 11};
    for (int i = 0; i < 2; i++) begin
      p[i] = make_pkt(80 + i, 1, 60);
      clock = due[i] - 7;
      send_in(p[i]);
    end
    clock = a;
    void'(apb_write(32'h0014, 1));
    for (int i = 2; i < 4; i++) begin
      p[i] = make_pkt(80 + i, 1, 60);
      clock = due[i] - 7;
      send_in(p[i]);
    end
    sb.advance(clock + 300, 1'b1);
    for (int i = 0; i < 4; i++)
      check(sb.flow_queue.exists(80 + i) && sb.flow_queue[80+i][0].adm_cycle == want[i],
            $sformatf("packet due in c + %0d requested in c + %0d", due[i] - c, want[i] - c));
  endtask

  // Drop events leave the FIFO one per cycle, ingress first, and wait for drop counter reads
  task automatic test_drop_fifo();
    longint key_in;
    longint key_ro;
    longint unsigned must;
    longint unsigned may;
    $display("test_drop_fifo");
    fresh();
    key_in = model.counter_key(CNT_DROP, 1, 3);
    key_ro = model.counter_key(CNT_DROP, 1, 9);
    for (int i = 0; i < 10; i++) begin
      model.drop_event(key_in, 100 + i, 100 + i, 1'b1);
      model.drop_event(key_ro, 100 + i, 100 + i, 1'b0);
    end
    model.drop_read_slots.push_back(105);
    // pops: ingress 101, 103, 106, 108, reorder 102, 104, 107
    model.drop_counted(key_in, 101, must, may);
    check(must == 0 && may == 0, "nothing counted in the slot of the first pop");
    model.drop_counted(key_in, 104, must, may);
    check(must == 2 && may == 2, "two ingress events counted by slot 104");
    model.drop_counted(key_ro, 106, must, may);
    check(must == 2 && may == 2, "two reorder events counted by slot 106");
    model.drop_counted(key_in, 107, must, may);
    check(must == 3 && may == 3, "third ingress event waits for the read slot");
    // an ingress event alone is on time, two due in one cycle are sent one after the other
    model.drop_event(key_in, 200, 203, 1'b1);
    model.drop_counted(key_in, 202, must, may);
    check(must == 11 && may == 11, "lone ingress event counted two cycles after it is sent");
    model.drop_event(key_in, 300, 303, 1'b1);
    model.drop_event(key_in, 300, 303, 1'b1);
    model.drop_counted(key_in, 302, must, may);
    check(must == 11 && may == 12, "ingress events due in one cycle leave in either order");
  endtask

  // A commit that halves the tick factor ends the tick in progress at the end of its period
  task automatic test_tick_factor();
    longint origin;
    $display("test_tick_factor");
    fresh();
    origin = model.tick_origin();
    check(model.tick_edge_after(origin, 1) == origin + 1024 &&
          model.tick_edge_after(origin, 3) == origin + 3072, "ticks of 4 periods");
    clock = origin + 1024 + 2 * 256 + 9;
    void'(apb_write(32'h0048, 2));
    void'(apb_write(32'h0014, 1));
    check(model.tick_edge_after(origin + 1024, 1) == origin + 1024 + 768 &&
          model.tick_edge_after(origin + 1024, 2) == origin + 1024 + 1280,
          "tick in progress ends with its third period, the next is two periods long");
  endtask

  // Scoreboard catches reordering inside a flow
  task automatic test_scoreboard_order();
    gk_packet a;
    gk_packet b;
    gk_packet c;
    int unsigned prior;
    $display("test_scoreboard_order");
    fresh();
    a = make_pkt(20, 3, 300);
    b = make_pkt(20, 3, 700);
    c = make_pkt(21, 3, 100);
    send_in(a);
    send_in(b);
    send_in(c);
    sb.on_egress(egress_copy(c, clock + 120));
    sb.on_egress(egress_copy(a, clock + 130));
    sb.on_egress(egress_copy(b, clock + 140));
    check(sb.errors == 0, "in-order egress accepted");

    // data given as 64 bytes per beat, with junk in lanes whose tkeep bit is low
    a = make_pkt(22, 3, 150);
    repeat (64 * 3 - 150) a.data.push_back(8'hee);
    send_in(a);
    b = egress_copy(a, clock + 100);
    b.keep = a.keep;
    b.data = a.data;
    b.data[170] = 8'h11;
    sb.on_egress(b);
    check(sb.errors == 0 && sb.flow_queue[22].size() == 0,
          "lane-aligned data compared on kept bytes");
    a = make_pkt(20, 3, 300);
    b = make_pkt(20, 3, 700);
    clock += 100;
    send_in(a);
    send_in(b);
    prior = sb.errors;
    sb.on_egress(egress_copy(b, clock + 120));
    sb.on_egress(egress_copy(a, clock + 140));
    check(sb.errors == prior + 1, "swapped egress within a flow is an error");
    sb.errors = prior;
    b = make_pkt(20, 3, 700);
    b.data[13] = 8'h01;
    send_in(b);
    sb.on_egress(egress_copy(b, clock + 120));
    check(sb.errors == prior + 1, "egress of a dropped packet is an error");
    sb.errors = prior;
    a = make_pkt(20, 3, 300);
    send_in(a);
    sb.final_check();
    check(sb.errors >= prior + 1, "packet that never left is an error");
  endtask

  // A return in cycle t counts from a start in t + 1, whose first beat comes two cycles later
  task automatic test_credits();
    gk_packet p;
    gk_credit_txn c;
    $display("test_credits");
    for (int early = 1; early >= 0; early--) begin
      model = new();
      sb = new(model);
      clock = 0;
      sb.on_reset(0);
      c = new();
      c.units = 4;
      c.cycle = 100;
      sb.on_credit(c);
      p = make_pkt(60, 6, 250);
      clock = 10;
      send_in(p);
      sb.on_egress(egress_copy(p, early ? 102 : 103));
      if (early) check(sb.errors == 1, "first beat at t + 2 after a 4-unit return is too early");
      else check(sb.errors == 0, "first beat at t + 3 after a 4-unit return is allowed");
    end
  endtask

  // Fluid GPS reference on a known schedule
  task automatic test_gps();
    gk_gps_checker gps;
    longint t;
    $display("test_gps");
    // weights 1 and 3, both backlogged, served 1 to 3 in 1,000-byte packets
    gps = new(2);
    gps.set_inv_weight(0, 3 * INV_WEIGHT_RESET);
    gps.set_inv_weight(1, INV_WEIGHT_RESET);
    gps.arrive(0, 0, 400000);
    gps.arrive(0, 1, 400000);
    t = 1;
    for (int i = 0; i < 100; i++) begin
      gps.dequeue(t, 0, 1000);
      repeat (3) gps.dequeue(t, 1, 1000);
      t += 64;
    end
    gps.advance(t + 1);
    check(gps.errors == 0, $sformatf("fair schedule within bound, worst %0.0f", gps.worst));
    check(gps.worst <= 1000.0, "fair schedule lags at most one packet");

    // unfair: slice 1 alone for 200 packets of 1,000 bytes, 16 cycles apart
    gps = new(2);
    gps.set_inv_weight(0, 3 * INV_WEIGHT_RESET);
    gps.set_inv_weight(1, INV_WEIGHT_RESET);
    gps.arrive(0, 0, 400000);
    gps.arrive(0, 1, 400000);
    t = 1;
    for (int i = 0; i < 200; i++) begin
      gps.dequeue(t, 1, 1000);
      t += 16;
    end
    gps.advance(t + 1);
    $display("  unfair schedule: %0d errors, worst %0.0f", gps.errors, gps.worst);
    // slice 0 is backlogged from cycle 0 and is owed 250 bytes of every dequeue, so both slices
    // are past 2 x 9,216 bytes from dequeue 74 on
    check(gps.errors == 2 * (200 - 73), $sformatf("unfair schedule found %0d times", gps.errors));
    check(gps.worst >= 50000.0 - 1.0, $sformatf("lag after 200 packets %0.0f", gps.worst));
  endtask

  // Joining without credit, first beat ahead of an arrival, settings at a decision, skips
  task automatic test_gps_rules();
    gk_gps_checker gps;
    int unsigned inv[];
    $display("test_gps_rules");
    // slice 1 idle while slice 0 takes 30 packets, then joins and shares equally
    gps = new(2);
    gps.arrive(0, 0, 1000000);
    for (int i = 0; i < 30; i++) gps.dequeue(10 + i, 0, 1000);
    gps.arrive(100, 1, 1000000);
    for (int i = 0; i < 40; i++) gps.dequeue(200 + i, i % 2, 1000);
    gps.advance(1000);
    check(gps.errors == 0 && gps.worst <= 1000.0,
          $sformatf("late joiner gets no credit for idle time, worst %0.0f", gps.worst));
    check(gps.fluid[1] == 20000.0, $sformatf("joiner fluid %0.0f of 20,000", gps.fluid[1]));

    // an arrival in the cycle of a first beat does not share its work
    gps = new(2);
    gps.arrive(0, 0, 100000);
    gps.arrive(5, 1, 100000);
    gps.dequeue(5, 0, 9000);
    gps.advance(6);
    check(gps.fluid[1] == 0.0, $sformatf("same-cycle arrival got %0.0f bytes", gps.fluid[1]));

    // weights 1:1 until decision 10, then 3:1, and a shaped stretch that restarts the reference
    gps = new(2);
    inv = new[2];
    inv = '{INV_WEIGHT_RESET, INV_WEIGHT_RESET};
    gps.settle(0, inv, 1'b0);
    inv = '{INV_WEIGHT_RESET, 3 * INV_WEIGHT_RESET};
    gps.settle(10, inv, 1'b0);
    inv = '{INV_WEIGHT_RESET, 3 * INV_WEIGHT_RESET};
    gps.settle(30, inv, 1'b1);
    gps.settle(40, inv, 1'b0);
    gps.arrive(0, 0, 1000000);
    gps.arrive(0, 1, 1000000);
    for (int i = 0; i < 10; i++) gps.dequeue(1 + i, i % 2, 1000);
    for (int i = 0; i < 20; i++) gps.dequeue(20 + i, i % 4 == 3, 1000);
    for (int i = 0; i < 10; i++) gps.dequeue(50 + i, 1, 1000);
    for (int i = 0; i < 20; i++) gps.dequeue(70 + i, i % 4 == 3, 1000);
    gps.dequeue(95, 1, 500, 1'b1);
    gps.advance(100);
    check(gps.errors == 0 && gps.worst <= 1000.0,
          $sformatf("weights follow the settings decision, worst %0.0f", gps.worst));
    check(gps.skipped_shaped == 10 && gps.skipped_open == 1 && gps.dequeues == 50,
          $sformatf("skips: %0d shaped, %0d open, %0d checked dequeues", gps.skipped_shaped,
                    gps.skipped_open, gps.dequeues));

    // the same weights applied one decision early are caught
    gps = new(2);
    inv = '{INV_WEIGHT_RESET, INV_WEIGHT_RESET};
    gps.settle(0, inv, 1'b0);
    inv = '{INV_WEIGHT_RESET, INV_WEIGHT_MAX};
    gps.settle(2, inv, 1'b0);
    gps.arrive(0, 0, 1000000);
    gps.arrive(0, 1, 1000000);
    for (int i = 0; i < 40; i++) gps.dequeue(1 + i, i % 2, 9216);
    gps.advance(100);
    check(gps.errors > 0, $sformatf("equal service against weights 1 and 256 is caught, worst %0.0f",
                                    gps.worst));

    // a commit in cycle 100 named as decision 3, two first beats before it and one waiting
    gps = new(2);
    gps.require_named = 1'b1;
    inv = '{INV_WEIGHT_RESET, INV_WEIGHT_RESET};
    gps.settle_after(-1, 0, inv, 1'b0);
    inv = '{INV_WEIGHT_RESET, 3 * INV_WEIGHT_RESET};
    gps.settle_after(100, 0, inv, 1'b0);
    gps.name_commit(3);
    gps.arrive(0, 0, 1000000);
    gps.arrive(0, 1, 1000000);
    for (int i = 0; i < 3; i++) gps.dequeue(50 + 40 * i, i % 2, 1000);
    for (int i = 0; i < 40; i++) gps.dequeue(200 + i, i % 4 == 3, 1000);
    gps.advance(300);
    check(gps.errors == 0 && gps.settings_applied == 2 && gps.weight[1] == effective_weight(3 * INV_WEIGHT_RESET),
          $sformatf("named boundary applied, %0d errors, worst %0.0f", gps.errors, gps.worst));

    // a named decision beyond the decisions that can wait, and a commit left unnamed
    gps = new(2);
    gps.require_named = 1'b1;
    gps.settle_after(100, 0, inv, 1'b0);
    gps.name_commit(200);
    gps.settle_switch(1, 400, inv, 1'b0);
    gps.arrive(0, 0, 1000000);
    for (int i = 0; i < 30; i++) gps.dequeue(50 + 20 * i, 0, 1000);
    gps.advance(1000);
    // first beats after an unnamed switch wait, and the end of the run releases them
    check(gps.errors == 1, $sformatf("first beats wait for an unnamed switch, %0d errors",
                                     gps.errors));
    gps.finishing = 1'b1;
    gps.advance(1000);
    check(gps.errors == 2, $sformatf("out-of-bound and unnamed boundaries caught, %0d errors",
                                     gps.errors));
  endtask

  // Committed bytes per 65,536-cycle window
  task automatic test_guarantee();
    gk_guarantee_checker g;
    $display("test_guarantee");
    // 1 byte per cycle committed, 1,024 bytes every 1,024 cycles for 300,000 cycles
    g = new(2);
    g.set_rate(0, 8 * 4096);
    for (longint t = 0; t < 300000; t += 1024) g.add(0, 0, t, 1024);
    g.final_check();
    check(g.errors == 0 && g.windows > 0, $sformatf("met guarantee, %0d windows", g.windows));
    // a gap of 12,000 cycles loses more than one maximum packet
    g = new(2);
    g.set_rate(0, 8 * 4096);
    for (longint t = 0; t < 300000; t += 1024) begin
      if (t < 100000 || t > 112000) g.add(0, 0, t, 1024);
      else g.add(0, 0, 112640, 0);
    end
    g.final_check();
    check(g.errors > 0, "starved window found");
  endtask

  // WF2Q+ model against the fluid GPS reference, weights 4,095 to 1
  task automatic test_wf2q_gps();
    gk_cfg_snapshot cfg;
    gk_sched_model sched;
    gk_gps_checker gps;
    int unsigned inv[4];
    longint t;
    $display("test_wf2q_gps");
    model = new();
    cfg = model.history[0];
    inv = '{inv_for_weight(4095), inv_for_weight(1), inv_for_weight(256), inv_for_weight(64)};
    foreach (inv[s]) cfg.inv_weight[s] = inv[s];
    sched = new(cfg);
    gps = new(4);
    foreach (inv[s]) gps.set_inv_weight(s, inv[s]);

    // every slice backlogged with mixed sizes from 78 to 9,216 bytes
    for (int i = 0; i < 400; i++) begin
      foreach (inv[s]) begin
        gk_sched_pkt p;
        p = new();
        p.slice = s;
        p.cls = 2 + (i % 6);
        p.flow = s * 8 + i % 3;
        p.bytes = (i * 7919 + s * 104729) % (MAX_PKT_BYTES - 77) + 78;
        sched.enqueue(p);
        gps.arrive(0, s, p.bytes);
      end
    end
    t = 2;
    for (int i = 0; i < 1300 && sched.decisions < 1200; i++) begin
      gk_sched_pkt p;
      p = sched.decide(t);
      if (p == null) begin
        t += 2;
        continue;
      end
      gps.dequeue(t, p.slice, p.bytes);
      t += 2 * ((p.bytes + 127) / 128);
    end
    gps.advance(t + 1);
    $display("  worst GPS lag %0.0f bytes on slice %0d", gps.worst, gps.worst_slice);
    check(sched.decisions == 1200, "scheduler served every decision");
    check(gps.errors == 0, $sformatf("WF2Q+ within 2 packets of GPS, worst %0.0f on slice %0d",
                                     gps.worst, gps.worst_slice));
  endtask

  // V moves four cycles after its decision starts, by the link cost over the effective weights
  // of the excess set, and by exactly the winner's own weight cost when it is alone
  task automatic test_vtime_rules();
    gk_cfg_snapshot cfg;
    gk_sched_model sched;
    gk_sched_pkt p;
    real weight_sum;
    longint want;
    $display("test_vtime_rules");
    model = new();
    cfg = model.history[0];
    cfg.inv_weight[0] = inv_for_weight(1);
    cfg.inv_weight[1] = inv_for_weight(4095);
    check(cfg.inv_weight[0] == 4194303 && cfg.inv_weight[1] == 1024,
          $sformatf("INV_WEIGHT %0d for weight 1 and %0d for weight 4,095", cfg.inv_weight[0],
                    cfg.inv_weight[1]));

    // slice 0 alone
    sched = new(cfg);
    for (int i = 0; i < 4; i++) begin
      p = new();
      p.slice = 0;
      p.cls = 2;
      p.bytes = MAX_PKT_BYTES;
      sched.enqueue(p);
    end
    p = sched.decide(0);
    check(p == null, "a head at an empty slice waits for the next slot");
    p = sched.decide(2);
    check(p != null && p.slice == 0 && !p.committed, "lone slice wins the excess decision");
    void'(sched.decide(4));
    check(sched.vtime == 0, $sformatf("V unchanged before cycle c + 4, %0d", sched.vtime));
    void'(sched.decide(6));
    want = longint'(MAX_PKT_BYTES) * cfg.inv_weight[0];
    check(sched.vtime == want, $sformatf("lone slice moves V by its weight cost, %0d of %0d",
                                         sched.vtime, want));

    // weight 1 and weight 4,095 share, so V moves by length x 2^22 / (E0 + E1)
    sched = new(cfg);
    for (int s = 0; s < 2; s++) begin
      for (int i = 0; i < 4; i++) begin
        p = new();
        p.slice = s;
        p.cls = 2;
        p.flow = s;
        p.bytes = s == 0 ? MAX_PKT_BYTES : 1518;
        sched.enqueue(p);
      end
    end
    void'(sched.decide(0));
    p = sched.decide(2);
    check(p != null && p.slice == 1, "weight 4,095 has the smaller F");
    void'(sched.decide(4));
    void'(sched.decide(6));
    weight_sum = effective_weight(cfg.inv_weight[0]) + effective_weight(cfg.inv_weight[1]);
    want = longint'($floor(1518.0 * 4194304.0 / weight_sum));
    check(sched.vtime == want && want < 1518 * 1024,
          $sformatf("V moves by the link cost over W_x, %0d of %0d", sched.vtime, want));
  endtask

  // Serve arrivals by the scheduler rules of the model one packet at a time at line rate and
  // check the excess share against fluid GPS. Arrival j of slice s comes at cycle at[s][j].
  function automatic gk_gps_checker rules_gps(gk_cfg_snapshot cfg, longint at[int][$],
                                              int unsigned bytes[int][$], longint upto,
                                              int unsigned join_slots = 1);
    gk_sched_model sched;
    gk_gps_checker gps;
    int next[int];
    longint t;
    sched = new(cfg);
    sched.join_slots = join_slots;
    gps = new(NUM_SLICES);
    foreach (cfg.inv_weight[s]) gps.set_inv_weight(s, cfg.inv_weight[s]);
    foreach (at[s]) next[s] = 0;
    t = 0;
    while (t < upto) begin
      gk_sched_pkt p;
      foreach (at[s]) begin
        while (next[s] < at[s].size() && at[s][next[s]] <= t) begin
          p = new();
          p.slice = s;
          p.cls = 2;
          p.flow = s;
          p.bytes = bytes[s][next[s]];
          sched.enqueue(p);
          gps.arrive(at[s][next[s]], s, p.bytes);
          next[s]++;
        end
      end
      gps.advance(t);
      p = sched.decide(t);
      if (p == null) begin
        t += 2;
        continue;
      end
      gps.dequeue(t + 1, p.slice, p.bytes);
      // next decision when the link has taken this packet, at 31.25 bytes per cycle
      t += 2 * ((longint'(p.bytes) + 20 + 62) / 63);
    end
    gps.advance(t + 2);
    foreach (at[s])
      $display("  slice %0d: served %0.0f bytes, fluid GPS %0.0f, S - V %0.1f packets of its own",
               s, gps.served[s], gps.fluid[s],
               real'(sched.slices[s].start - sched.vtime) / real'(MAX_PKT_BYTES * cfg.inv_weight[s]));
    return gps;
  endfunction

  // Review cases S1 and S2 served by the rules of the model alone
  task automatic test_weight_cases();
    gk_cfg_snapshot cfg;
    gk_gps_checker gps;
    longint at[int][$];
    int unsigned bytes[int][$];
    $display("test_weight_cases");

    // S1: weight 1 of 9,216-byte packets, then weight 4,095 joins, then a second one
    model = new();
    cfg = model.history[0];
    cfg.inv_weight[0] = inv_for_weight(1);
    cfg.inv_weight[1] = inv_for_weight(4095);
    cfg.inv_weight[2] = inv_for_weight(4095);
    for (int j = 0; j < 400; j++) begin
      at[0].push_back(longint'(j) * 100);
      bytes[0].push_back(MAX_PKT_BYTES);
    end
    for (int j = 0; j < 4000; j++) begin
      at[1].push_back(20000 + longint'(j) * 20);
      bytes[1].push_back(78 + (j * 7919) % 1441);
      at[2].push_back(60000 + longint'(j) * 25);
      bytes[2].push_back(78 + (j * 104729) % (MAX_PKT_BYTES - 77));
    end
    // A joining slice sits out one decision, which the weight-1 slice wins alone and so moves V by
    // about C. The update raises the joiner to the new V, so it gains no share from that move.
    gps = rules_gps(cfg, at, bytes, 140000, 0);
    $display("  S1 rules alone, joining slice competing at once: %s", gps.summary());
    check(gps.errors == 0 && gps.checks > 0,
          $sformatf("S1 within the bound with an immediate join, worst %0.0f bytes", gps.worst));
    gps = rules_gps(cfg, at, bytes, 140000);
    $display("  S1 rules alone, joining slice competing from the decision after the next: %s",
             gps.summary());
    check(gps.errors == 0 && gps.checks > 0,
          $sformatf("S1 within the bound, worst %0.0f bytes", gps.worst));

    // S2: weights 4,000 and 3,972 with 1,518-byte packets, slice 1 empties and rejoins
    model = new();
    cfg = model.history[0];
    cfg.inv_weight[0] = inv_for_weight(4000);
    cfg.inv_weight[1] = inv_for_weight(3972);
    at.delete();
    bytes.delete();
    for (int j = 0; j < 3000; j++) begin
      at[0].push_back(longint'(j) * 40);
      bytes[0].push_back(1518);
    end
    for (int r = 0; r < 20; r++) begin
      // a burst of 4 to 40 packets every 6,000 cycles, faster than its share
      for (int j = 0; j < 4 + (r * 13) % 37; j++) begin
        at[1].push_back(1000 + longint'(r) * 6000 + longint'(j) * 60);
        bytes[1].push_back(1518);
      end
    end
    gps = rules_gps(cfg, at, bytes, 125000);
    $display("  S2 rules alone: %s", gps.summary());
    check(gps.errors == 0 && gps.checks > 0,
          $sformatf("S2 within the bound, worst %0.0f bytes", gps.worst));
  endtask

  // Review case W4 by the rules of the model alone: weight-1 slice 0 of maximum packets wins
  // beside weight-4,095 slice 1, and a switch right after that win raises it to weight 4,095.
  // Decisions run back to back, so the V of eligibility lags and slice 0 can win early.
  function automatic gk_gps_checker raise_after_win(bit hold, output real lead,
                                                    output longint switch_cycle);
    gk_ref_model other;
    gk_cfg_snapshot cfg;
    gk_cfg_snapshot raised;
    gk_sched_model sched;
    gk_gps_checker gps;
    int unsigned wins;
    bit switched;
    longint t;
    model = new();
    other = new();
    cfg = model.history[0];
    raised = other.history[0];
    cfg.inv_weight[0] = inv_for_weight(1);
    cfg.inv_weight[1] = inv_for_weight(4095);
    raised.inv_weight[0] = inv_for_weight(4095);
    raised.inv_weight[1] = inv_for_weight(4095);
    sched = new(cfg);
    sched.hold_at_switch = hold;
    gps = new(NUM_SLICES);
    gps.set_inv_weight(0, cfg.inv_weight[0]);
    gps.set_inv_weight(1, cfg.inv_weight[1]);
    gps.keep_checks = 1;
    gps.bound = 1.0e18;
    lead = 0.0;
    switch_cycle = -1;

    // both slices backlogged from cycle 0
    for (int j = 0; j < 3000; j++) begin
      for (int s = 0; s < 2; s++) begin
        gk_sched_pkt p;
        p = new();
        p.slice = s;
        p.cls = 2;
        p.flow = s;
        p.bytes = s == 0 ? MAX_PKT_BYTES : 78 + (j * 7919) % 1441;
        sched.enqueue(p);
        gps.arrive(0, s, p.bytes);
      end
    end
    wins = 0;
    switched = 1'b0;
    t = 0;
    while (sched.decisions < 2500) begin
      gk_sched_pkt p;
      gps.advance(t);
      p = sched.decide(t);
      if (p == null) begin
        t += 2;
        continue;
      end
      gps.dequeue(t + 1, p.slice, p.bytes);
      if (p.slice == 1) wins++;
      t += 2;

      // switch before the next decision once slice 0 has won after slice 1
      if (!switched && p.slice == 0 && wins > 0) begin
        int unsigned inv[];
        inv = new[NUM_SLICES];
        foreach (inv[s]) inv[s] = raised.inv_weight[s];
        sched.switch_set(raised, t - 1);
        lead = real'(sched.switch_offset[0]) / real'(WEIGHT_COST_MAX);
        gps.settle(gps.decisions, inv, 1'b0);
        gps.worst = 0.0;
        switch_cycle = t;
        switched = 1'b1;
      end
    end
    gps.advance(t + 2);
    check(switched, "slice 0 won beside slice 1 before the switch");
    return gps;
  endfunction

  // The hold at a switch moves only the slices whose INV_WEIGHT changes, to within Cw of V
  task automatic test_switch_hold();
    gk_ref_model other;
    gk_cfg_snapshot cfg;
    gk_cfg_snapshot next;
    gk_sched_model sched;
    longint cw;
    $display("test_switch_hold");
    model = new();
    other = new();
    cfg = model.history[0];
    next = other.history[0];
    cfg.inv_weight[0] = inv_for_weight(1);
    cfg.inv_weight[1] = inv_for_weight(1);
    cfg.inv_weight[2] = inv_for_weight(4095);
    next.inv_weight[0] = inv_for_weight(4095);
    next.inv_weight[1] = inv_for_weight(1);
    next.inv_weight[2] = inv_for_weight(1);
    sched = new(cfg);
    sched.vtime = 1000 * WEIGHT_ONE;
    sched.slices[0].start = sched.vtime + WEIGHT_COST_MAX - 5;
    sched.slices[1].start = sched.vtime + WEIGHT_COST_MAX - 5;
    sched.slices[2].start = sched.vtime - WEIGHT_COST_MAX + MAX_PKT_BYTES + 7;
    sched.switch_set(next, 11);
    cw = longint'(MAX_PKT_BYTES) * 1024;
    check(sched.slices[0].start == sched.vtime + cw,
          $sformatf("a raised slice ahead of V is held at V + Cw, S - V = %0d",
                    sched.slices[0].start - sched.vtime));
    check(sched.slices[1].start == sched.vtime + WEIGHT_COST_MAX - 5,
          "a slice whose weight stays keeps its S");
    check(sched.slices[2].start == sched.vtime - WEIGHT_COST_MAX + MAX_PKT_BYTES + 7,
          "a cut slice within its new Cw of V keeps its S");
    check(sched.holds == 1 && sched.switch_offset[0] == WEIGHT_COST_MAX - 5,
          $sformatf("one hold, offset before it %0d", sched.switch_offset[0]));

    // a lagging slice raised to 4,095 is held at V - Cw
    sched = new(cfg);
    sched.vtime = 1000 * WEIGHT_ONE;
    sched.slices[0].start = sched.vtime - WEIGHT_COST_MAX + 3;
    sched.switch_set(next, 11);
    check(sched.slices[0].start == sched.vtime - cw,
          $sformatf("a raised slice behind V is held at V - Cw, S - V = %0d",
                    sched.slices[0].start - sched.vtime));
  endtask

  task automatic test_weight_raise();
    gk_gps_checker gps;
    real lead;
    longint switch_cycle;
    int unsigned over;
    $display("test_weight_raise");
    for (int hold = 0; hold < 2; hold++) begin
      gps = raise_after_win(hold, lead, switch_cycle);
      over = 0;
      foreach (gps.kept_cycle[i])
        if (gps.kept_cycle[i] < switch_cycle) continue;
        else if (gps.kept_fluid[i] - gps.kept_served[i] > 2.0 * MAX_PKT_BYTES ||
            gps.kept_served[i] - gps.kept_fluid[i] > 2.0 * MAX_PKT_BYTES)
          over++;
      $display("  S %s at the switch, slice 0 %0.3f C ahead of V before it: worst lag after it %0.0f bytes on slice %0d (%s fluid), %0d of %0d checks over %0d",
               hold ? "held" : "kept", lead, gps.worst, gps.worst_slice,
               gps.worst_ahead > 0.0 ? "ahead of" : "behind", over, gps.checks,
               2 * MAX_PKT_BYTES);
      if (hold)
        check(over == 0 && gps.checks > 0,
              $sformatf("W4 within the bound with S held at the switch, worst %0.0f bytes",
                        gps.worst));
    end
  endtask

  // Committed tier holds its rate against a flood
  task automatic test_commit_tier();
    gk_cfg_snapshot cfg;
    gk_sched_model sched;
    gk_guarantee_checker g;
    longint t;
    $display("test_commit_tier");
    model = new();
    cfg = model.history[0];
    // slice 0 committed 8 bytes per cycle, 64 bytes per period
    cfg.slice[0].commit.rate = 24'(64 * 4096);
    cfg.slice[0].commit.depth = 20'd16384;
    cfg.commit_inv[0] = (longint'(1) << COMMIT_FRAC_BITS) / 8;
    cfg.inv_weight[1] = inv_for_weight(4095);
    sched = new(cfg);
    g = new(2);
    g.set_rate(0, 64 * 4096);
    for (int i = 0; i < 3000; i++) begin
      gk_sched_pkt p;
      p = new();
      p.slice = i % 2;
      p.cls = 2;
      p.flow = p.slice;
      p.bytes = p.slice == 0 ? 1500 : 9216;
      sched.enqueue(p);
    end
    t = 0;
    for (int i = 0; i < 2600 && sched.decisions < 2500; i++) begin
      gk_sched_pkt p;
      p = sched.decide(t);
      if (p == null) begin
        t += 2;
        continue;
      end
      if (p.slice == 0) g.add(0, 0, t, p.bytes);
      t += 2 * ((p.bytes + 127) / 128);
    end
    g.final_check();
    check(g.errors == 0 && g.windows > 0,
          $sformatf("committed slice met its rate in %0d windows, %0d committed bytes", g.windows,
                    sched.slices[0].committed_bytes));
  endtask

  // Committed slices kept backlogged beside an excess flood, served by the scheduler rules of the
  // model alone. A decision starts while fewer than the given cells are decided ahead, each cell
  // counted until its last byte leaves the link, and its packet starts start_delay cycles later
  // at the earliest. The flood sends random lengths, or 78 bytes and then 9,216 bytes in turns
  // of flood_turn cycles when flood_turn is nonzero.
  function automatic gk_guarantee_checker commit_alone(gk_cfg_snapshot cfg, int unsigned committed[$],
                                                       int unsigned len_min[int],
                                                       int unsigned len_max[int],
                                                       int flood, longint flood_turn,
                                                       int unsigned cells,
                                                       int unsigned start_delay,
                                                       longint cycles, int unsigned seed,
                                                       output longint least_at,
                                                       output longint idle);
    gk_sched_model sched;
    gk_guarantee_checker g;
    int unsigned queued[int];
    real ends[$];
    real link_free;
    longint t;
    process::self().srandom(seed);
    sched = new(cfg);
    g = new(NUM_SLICES);
    g.quiet = 1'b1;
    foreach (committed[k]) g.set_rate(committed[k], cfg.slice[committed[k]].commit.rate);
    foreach (committed[k]) queued[committed[k]] = 0;
    if (flood >= 0) queued[flood] = 0;
    link_free = 0.0;
    idle = 0;
    t = 0;
    while (t < cycles) begin
      gk_sched_pkt p;
      real begin_at;
      int unsigned n;

      // keep every slice backlogged
      foreach (queued[s]) begin
        while (queued[s] < 8) begin
          p = new();
          p.slice = s;
          p.cls = 2;
          p.flow = s;
          if (s != flood) p.bytes = $urandom_range(len_max[s], len_min[s]);
          else if (flood_turn == 0) p.bytes = $urandom_range(MAX_PKT_BYTES, 78);
          else p.bytes = (t / flood_turn) % 2 == 0 ? 78 : MAX_PKT_BYTES;
          p.release_cycle = t;
          sched.enqueue(p);
          queued[s]++;
        end
      end

      // wait for the decided cells to fall below the limit
      while (ends.size() > 0 && ends[0] <= real'(t)) void'(ends.pop_front());
      if (ends.size() >= cells) begin
        t = longint'($ceil(ends[ends.size() - cells]));
        t += t % 2;
        continue;
      end
      p = sched.decide(t);
      if (p == null) begin
        t += 2;
        continue;
      end
      queued[p.slice]--;

      // start when the link is free, and count each cell until its last byte has left
      begin_at = real'(t + start_delay);
      if (link_free > begin_at) begin_at = link_free;
      else if (t > 1000) idle += longint'($ceil(begin_at - link_free));
      link_free = begin_at + real'(p.bytes + 20) / 31.25;
      n = cells_for_len(LEN_W'(p.bytes));
      for (int unsigned c = 1; c <= n; c++) begin
        real cell_end;
        cell_end = begin_at + real'(c * CELL_BYTES) / 31.25;
        ends.push_back(cell_end < link_free ? cell_end : link_free);
      end
      if (p.slice != flood) g.add(p.slice, p.release_cycle, longint'($ceil(begin_at)), p.bytes);
      t += 2;
    end
    g.final_check();
    least_at = -1;
    foreach (committed[k]) begin
      int unsigned s;
      s = committed[k];
      if (g.least_margin.exists(s) && (least_at < 0 || g.least_margin[s] < g.least_margin[least_at]))
        least_at = s;
    end
    return g;
  endfunction

  // Committed slices at the edge of the conditions of the committed guarantee, and cases outside
  // them, by the scheduler rules of the model alone with 1 and with 30 cells decided ahead
  task automatic test_commit_bound();
    localparam int unsigned DEEP_BYTES = 20'hF_FFFF;
    localparam longint RUN_CYCLES = 240000;
    string names[$];
    int unsigned counts[$];
    int unsigned shortest[$];
    int unsigned longest[$];
    bit deep[$];
    int unsigned cell_limits[2] = '{1, 30};
    int unsigned delays[2] = '{1, 34};
    $display("test_commit_bound");
    names = '{"two slices of 78 to 1,518 bytes", "eight slices of 1,024 to 1,518 bytes",
              "two slices of 1,024 to 1,518 bytes beside a deep lowest-rate slice"};
    counts = '{2, 8, 2};
    shortest = '{78, 1024, 1024};
    longest = '{1518, 1518, 1518};
    deep = '{1'b0, 1'b0, 1'b1};
    if (NUM_SLICES >= 64) begin
      names.push_back("64 slices of 1,024 to 1,518 bytes");
      counts.push_back(64);
      shortest.push_back(1024);
      longest.push_back(1518);
      deep.push_back(1'b0);
    end

    foreach (names[i]) begin
      gk_commit_condition cond;
      gk_cfg_snapshot cfg;
      int unsigned committed[$];
      int unsigned len_min[int];
      int unsigned len_max[int];
      int unsigned rate;
      int flood;
      string flood_text;
      int unsigned worst_short;
      longint least_bytes;
      real least_need;

      // Rates at the edge for 30 cells decided ahead, as in the guarantee edge tests
      model = new();
      cfg = model.history[0];
      cond = new();
      cond.decided_cells = 30;
      if (deep[i]) cond.add(COMMIT_RATE_MIN, MAX_PKT_BYTES, MAX_PKT_BYTES);
      for (int k = 0; k < counts[i]; k++) cond.add(0, shortest[i], longest[i]);
      rate = cond.edge_rate(deep[i] ? 1 : 0);
      for (int k = 0; k < counts[i]; k++) begin
        committed.push_back(k);
        len_min[k] = shortest[i];
        len_max[k] = longest[i];
        cfg.slice[k].commit.rate = RATE_W'(rate);
        cfg.slice[k].commit.depth = '0;
        cfg.commit_inv[k] = commit_inv_for(rate);
        cfg.inv_weight[k] = inv_for_weight(1);
      end
      if (deep[i]) begin
        int unsigned low;
        low = counts[i];
        committed.push_back(low);
        len_min[low] = MAX_PKT_BYTES;
        len_max[low] = MAX_PKT_BYTES;
        cfg.slice[low].commit.rate = RATE_W'(COMMIT_RATE_MIN);
        cfg.slice[low].commit.depth = DEPTH_W'(DEEP_BYTES);
        cfg.commit_inv[low] = commit_inv_for(COMMIT_RATE_MIN);
        cfg.inv_weight[low] = inv_for_weight(1);
      end
      flood = committed.size() < NUM_SLICES ? int'(committed.size()) : -1;
      if (flood >= 0) cfg.inv_weight[flood] = inv_for_weight(4095);
      flood_text = "";
      if (flood >= 0) flood_text = ", excess flood of 78 to 9,216 bytes";
      $display("  %s at COMMIT_RATE %0d (%0.3f bytes per cycle)%s: %s", names[i], rate,
               real'(rate) / 32768.0, flood_text, cond.summary());
      check(cond.holds(), $sformatf("%s: settings inside the conditions", names[i]));

      foreach (cell_limits[c]) begin
        longint idle_most;
        worst_short = 0;
        least_bytes = -1;
        least_need = 0.0;
        idle_most = 0;
        for (int unsigned seed = 1; seed <= 8; seed++) begin
          gk_guarantee_checker g;
          longint least_at;
          longint idle;
          g = commit_alone(cfg, committed, len_min, len_max, flood, 0, cell_limits[c], delays[c],
                           RUN_CYCLES, seed, least_at, idle);
          if (idle > idle_most) idle_most = idle;
          if (g.errors > worst_short) worst_short = g.errors;
          if (least_at >= 0 && (least_bytes < 0 || real'(g.least_bytes[least_at]) - g.least_need[least_at] <
                                real'(least_bytes) - least_need)) begin
            least_bytes = g.least_bytes[least_at];
            least_need = g.least_need[least_at];
          end
          // The conditions assume a link that never waits for a decision while packets wait.
          // With one cell decided ahead each packet waits for the last cell of the one before,
          // so the windows of such a run are printed and not checked.
          if (idle == 0)
            check(g.windows > 0 && g.errors == 0,
                  $sformatf("%s, %0d cells ahead, seed %0d: %0d of %0d windows short, least %0d against %0.0f",
                            names[i], cell_limits[c], seed, g.errors, g.windows,
                            least_at >= 0 ? g.least_bytes[least_at] : 0,
                            least_at >= 0 ? g.least_need[least_at] : 0.0));
          else check(cell_limits[c] == 1, $sformatf("%s: link idle %0d cycles with %0d cells ahead",
                                                    names[i], idle, cell_limits[c]));
        end
        $display("    %0d cells ahead, start %0d cycles after the decision, seeds 1 to 8: least window %0d bytes against %0.0f (margin %0.0f), at most %0d short windows in a run, link idle at most %0d cycles in a run while packets waited%s",
                 cell_limits[c], delays[c], least_bytes, least_need, real'(least_bytes) - least_need,
                 worst_short, idle_most, idle_most > 0 ? ", so the windows were not checked" : "");
      end
    end
  endtask

  // Cases outside the conditions of the committed guarantee, by the rules of the model alone
  task automatic test_commit_outside();
    gk_cfg_snapshot cfg;
    gk_commit_condition cond;
    gk_guarantee_checker g;
    int unsigned committed[$];
    int unsigned len_min[int];
    int unsigned len_max[int];
    int unsigned rate;
    longint least_at;
    longint idle;
    $display("test_commit_outside");

    // One slice of maximum packets owed 100.04 packets a window, beside a flood of 78-byte and
    // then 9,216-byte packets: the start lag changes by about one flood packet
    model = new();
    cfg = model.history[0];
    rate = int'(100.04 * real'(MAX_PKT_BYTES) / 65536.0 * 32768.0);
    cfg.slice[0].commit.rate = RATE_W'(rate);
    cfg.slice[0].commit.depth = '0;
    cfg.commit_inv[0] = commit_inv_for(rate);
    cfg.inv_weight[0] = inv_for_weight(1);
    cfg.inv_weight[1] = inv_for_weight(4095);
    committed.push_back(0);
    len_min[0] = MAX_PKT_BYTES;
    len_max[0] = MAX_PKT_BYTES;
    cond = new();
    cond.add(rate, MAX_PKT_BYTES, MAX_PKT_BYTES);
    for (int unsigned cells = 1; cells <= 30; cells += 29) begin
      cond.decided_cells = cells;
      g = commit_alone(cfg, committed, len_min, len_max, 1, 30000, cells, cells == 1 ? 1 : 34,
                       240000, 1, least_at, idle);
      $display("  one slice of 9,216 bytes at %0.3f bytes per cycle beside a flood that turns from 78 to 9,216 bytes: %s; least window %0d against %0.0f, %0d of %0d windows short, link idle %0d cycles",
               real'(rate) / 32768.0, cond.summary(), g.least_bytes[0], g.least_need[0], g.errors,
               g.windows, idle);
      check(!cond.holds() && g.errors > 0,
            $sformatf("own start lag outside condition 2 misses the figure with %0d cells ahead",
                      cells));
    end

    // Review case Y4: 0.285 bytes per cycle of 9,216-byte packets beside the rest of the link's
    // packet-byte rate for 1,518-byte packets
    model = new();
    cfg = model.history[0];
    committed.delete();
    len_min.delete();
    len_max.delete();
    begin
      int unsigned rate_a;
      int unsigned rate_b;
      rate_a = int'(0.285 * 32768.0);
      rate_b = int'((31.25 * 1518.0 / 1538.0 - 0.285 * 9236.0 / 9216.0) * 32768.0);
      cfg.slice[0].commit.rate = RATE_W'(rate_a);
      cfg.slice[1].commit.rate = RATE_W'(rate_b);
      cfg.commit_inv[0] = commit_inv_for(rate_a);
      cfg.commit_inv[1] = commit_inv_for(rate_b);
      for (int s = 0; s < 2; s++) begin
        cfg.slice[s].commit.depth = '0;
        cfg.inv_weight[s] = inv_for_weight(1);
        committed.push_back(s);
      end
      len_min[0] = MAX_PKT_BYTES;
      len_max[0] = MAX_PKT_BYTES;
      len_min[1] = 1518;
      len_max[1] = 1518;
      cfg.inv_weight[2] = inv_for_weight(4095);
      cond = new();
      cond.add(rate_a, MAX_PKT_BYTES, MAX_PKT_BYTES);
      cond.add(rate_b, 1518, 1518);
      for (int unsigned cells = 1; cells <= 30; cells += 29) begin
        cond.decided_cells = cells;
        g = commit_alone(cfg, committed, len_min, len_max, 2, 0, cells, cells == 1 ? 1 : 34,
                         240000, 1, least_at, idle);
        $display("  Y4 with %0d cells ahead: %s; slice 0 least %0d against %0.0f, slice 1 least %0d against %0.0f, %0d of %0d windows short, link idle %0d cycles",
                 cells, cond.summary(), g.least_bytes[0], g.least_need[0], g.least_bytes[1],
                 g.least_need[1], g.errors, g.windows, idle);
        check(!cond.holds() && g.windows > 0, "Y4 lies outside the conditions");
      end
    end
  endtask

  // Idle slice keeps its reservation while two others fill the shared pool
  task automatic test_reservation();
    int unsigned a;
    int unsigned b;
    int unsigned free_a;
    int unsigned free_b;
    int unsigned c;
    int unsigned got[3];
    $display("test_reservation");
    fresh();
    void'(apb_write(32'h1000 + 32'h2c, 32'h3));
    void'(apb_write(32'h1100 + 32'h2c, 32'h3));
    void'(apb_write(32'h1080 + 32'h28, 64));
    void'(apb_write(32'h0014, 1));
    clock += 50;

    // slice 0 with alpha 8: occ + 1 <= 8 (N - 64 - occ)
    a = (8 * NUM_CELLS - 513) / 9 + 1;
    free_a = NUM_CELLS - 64 - a;
    // slice 2 with alpha 8 on what is left, and at least one free cell
    b = (8 * free_a - 1) / 9;
    if (b > free_a - 1) b = free_a - 1;
    b = b + 1;
    free_b = free_a - b;
    // slice 1 takes its 64 reserved cells, then half of the rest with alpha 1
    c = 64 + (free_b - 1) / 2 + 1;
    for (int i = 0; i < a + 3; i++) send_in(make_pkt(100 + i % 8, 0, 90));
    for (int i = 0; i < b + 3; i++) send_in(make_pkt(200 + i % 8, 2, 90));
    for (int i = 0; i < c + 3; i++) send_in(make_pkt(300 + i % 8, 1, 90));
    sb.advance(clock + 100, 1'b1);
    got = '{0, 0, 0};
    foreach (sb.flow_queue[f]) foreach (sb.flow_queue[f][i]) got[sb.flow_queue[f][i].slice]++;
    check(got[0] == a, $sformatf("slice 0 admitted %0d, expected %0d", got[0], a));
    check(got[2] == b, $sformatf("slice 2 admitted %0d, expected %0d", got[2], b));
    check(got[1] == c, $sformatf("slice 1 admitted %0d, expected %0d", got[1], c));
    check(count_drops(DROP_BUFFER) == 9, "three BUFFER drops per slice");
  endtask

  // Flow cap through the indirect window and register refusals
  task automatic test_flow_cap_and_registers();
    int unsigned prior;
    $display("test_flow_cap_and_registers");
    fresh();
    void'(apb_write(32'h0060, 7));
    void'(apb_write(32'h0064, 3));
    void'(apb_write(32'h0068, 2));
    clock += 50;
    repeat (4) send_in(make_pkt(7, 4, 200));
    sb.advance(clock + 100, 1'b1);
    check(sb.flow_queue[7].size() == 3, "cap of 3 cells admits three one-cell packets");
    check(count_drops(DROP_FLOW_CAP) == 1, "fourth packet dropped as FLOW_CAP");

    // refusals the bench must see with pslverr
    prior = sb.errors;
    void'(apb_write(32'h1000, 0, 1));
    void'(apb_write(32'h0064, NUM_CELLS + 1, 1));
    void'(apb_write(32'h1044, 9215, 1));
    void'(apb_write(32'h102c, 4, 1));
    void'(apb_write(32'h0000, 1, 1));
    void'(apb_write(32'h1038, 1, 1));
    apb_read(32'h103c, 0, 1);
    if (NUM_SLICES < 64) apb_read(32'h1000 + NUM_SLICES * 32'h80, 0, 1);
    apb_read(32'h4000 + 6 * 8, 0, 1);
    apb_read(32'h0000, 32'h474b_544d);
    apb_read(32'h0040, 0, 1);
    void'(apb_write(32'h0040, 4, 1));
    void'(apb_write(32'h1000, INV_WEIGHT_MIN - 1, 1));
    apb_read(32'h1000, INV_WEIGHT_RESET);
    void'(apb_write(32'h1000, INV_WEIGHT_MIN));
    apb_read(32'h1000, INV_WEIGHT_MIN);
    void'(apb_write(32'h1000, 32'h0040_0000, 1));
    void'(apb_write(32'h1000, 32'hFFFF_FFFF));
    apb_read(32'h1000, INV_WEIGHT_MAX);
    apb_read(32'h0048, 4);
    apb_read(32'h004c, 16);
    apb_read(32'h1030, NUM_CELLS);
    check(sb.errors == prior, "refusals and reset values as specified");
    void'(apb_write(32'h1000, 0, 0));
    apb_read(32'h0044, 9000);
    check(sb.errors == prior + 2, "missing refusal and wrong read value are errors");
    sb.errors = prior;
  endtask

  // Counters read through APB once settled
  task automatic test_counters();
    gk_packet p;
    gk_packet sent[$];
    int unsigned prior;
    $display("test_counters");
    fresh();
    for (int i = 0; i < 5; i++) begin
      p = make_pkt(30, 5, 100 + 100 * i);
      send_in(p);
      sent.push_back(p);
    end
    p = make_pkt(31, 5, 200);
    p.data[37] = 8'h00;
    send_in(p);
    p = make_pkt(31, 5, 200);
    p.data[37] = 8'h00;
    send_in(p);
    foreach (sent[i]) sb.on_egress(egress_copy(sent[i], clock + 10 + 20 * i));
    clock += 1000;
    prior = sb.errors;
    // bytes 100 + 200 + 300 + 400 + 500
    apb_read(32'h3000 + 5 * 32'h10, 1500);
    apb_read(32'h3000 + 5 * 32'h10 + 4, 0);
    apb_read(32'h3000 + 5 * 32'h10 + 8, 5);
    apb_read(32'h4000 + 5 * 32'h80 + 3 * 8, 2);
    apb_read(32'h4000 + 5 * 32'h80 + 3 * 8 + 4, 0);
    apb_read(32'h3800, 0);
    check(sb.errors == prior, "settled counters match");
    apb_read(32'h4000 + 5 * 32'h80 + 3 * 8, 3);
    check(sb.errors == prior + 1, "wrong drop count is an error");
    sb.errors = prior;
  endtask

  // Mixed traffic sent back in release order leaves no error and settled counters
  task automatic test_stream();
    gk_packet sent[$];
    longint out_cycle;
    longint unsigned bytes[4];
    int unsigned prior;
    $display("test_stream");
    fresh();
    bytes = '{0, 0, 0, 0};
    out_cycle = 0;
    for (int i = 0; i < 4000; i++) begin
      gk_packet p;
      p = make_pkt(70 + i % 8, i % 4, 78 + (i * 337) % 1440, 1, i / 8, 40 + i % 8,
                   (i % 8) % 3 != 0);
      send_in(p);
      sent.push_back(p);
      // the egress runs about 60 cycles behind and drains in order
      while (sent.size() > 0 && sent[0].last_cycle + 60 < clock) begin
        gk_packet q;
        q = sent.pop_front();
        if (out_cycle < q.last_cycle + 40) out_cycle = q.last_cycle + 40;
        sb.on_egress(egress_copy(q, out_cycle));
        bytes[q.slice] += q.length;
        out_cycle += q.keep.size();
      end
    end
    foreach (sent[i]) begin
      if (out_cycle < sent[i].last_cycle + 40) out_cycle = sent[i].last_cycle + 40;
      sb.on_egress(egress_copy(sent[i], out_cycle));
      bytes[sent[i].slice] += sent[i].length;
      out_cycle += sent[i].keep.size();
    end
    clock = out_cycle + 1000;
    prior = sb.errors;
    for (int s = 0; s < 4; s++) apb_read(32'h3000 + s * 32'h10, 32'(bytes[s]));
    check(sb.errors == prior, "transmit byte counters settled");
    sb.final_check();
    check(sb.errors == 0 && sb.egress_count == 4000, $sformatf("4,000 packets, %0d errors",
          sb.errors));
  endtask

  initial begin
    passed = 0;
    failed = 0;
    next_id = 1;
    $display("tb_model: NUM_SLICES %0d NUM_FLOWS %0d NUM_CONTEXTS %0d NUM_CELLS %0d", NUM_SLICES,
             NUM_FLOWS, NUM_CONTEXTS, NUM_CELLS);
    fresh();
    check(sb.errors == 0, "fresh scoreboard has no errors");
    test_parse();
    test_alpha_threshold();
    test_release_timing();
    test_commit_pause();
    test_late_slot_release();
    test_reorder_basic();
    test_reorder_wrap();
    test_reorder_jump();
    test_reorder_flush();
    test_held_cap();
    test_timeout();
    test_timeout_open();
    test_timeout_window();
    test_timeout_carry();
    test_timeout_jump();
    test_enable_change();
    test_boundary_admission();
    test_pause_catch_up();
    test_drop_fifo();
    test_tick_factor();
    test_scoreboard_order();
    test_credits();
    test_gps();
    test_gps_rules();
    test_guarantee();
    test_wf2q_gps();
    test_vtime_rules();
    test_weight_cases();
    test_switch_hold();
    test_weight_raise();
    test_reservation();
    test_flow_cap_and_registers();
    test_counters();
    test_stream();
    test_commit_tier();
    test_commit_bound();
    test_commit_outside();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end
endmodule

