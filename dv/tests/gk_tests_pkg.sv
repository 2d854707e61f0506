// Gakyid-TM top-level tests
package gk_tests_pkg;

  import gk_pkg::*;
  import gk_txn_pkg::*;
  import gk_tb_pkg::*;
  import gk_model_pkg::*;

  // Global registers
  localparam bit [15:0] REG_ID = 16'h0000;
  localparam bit [15:0] REG_VERSION = 16'h0004;
  localparam bit [15:0] REG_BUILD0 = 16'h0008;
  localparam bit [15:0] REG_BUILD1 = 16'h000C;
  localparam bit [15:0] REG_STATUS = 16'h0010;
  localparam bit [15:0] REG_COMMIT = 16'h0014;
  localparam bit [15:0] REG_SCRATCH = 16'h0018;
  localparam bit [15:0] REG_COMMIT_DECISIONS = 16'h001C;
  localparam bit [15:0] REG_INT_STATUS = 16'h0020;
  localparam bit [15:0] REG_INT_ENABLE = 16'h0024;
  localparam bit [15:0] REG_CREDIT_OVERFLOWS = 16'h0028;
  localparam bit [15:0] REG_FLOW_QUANTUM = 16'h0044;
  localparam bit [15:0] REG_TICK_FACTOR = 16'h0048;
  localparam bit [15:0] REG_TIMEOUT_TICKS = 16'h004C;
  localparam bit [15:0] REG_CAP_INDEX = 16'h0060;
  localparam bit [15:0] REG_CAP_VALUE = 16'h0064;
  localparam bit [15:0] REG_CAP_CMD = 16'h0068;

  // Per-slice block offsets
  localparam bit [15:0] SLICE_BASE = 16'h1000;
  localparam bit [15:0] SLICE_STRIDE = 16'h0080;
  localparam bit [15:0] S_INV_WEIGHT = 16'h00;
  localparam bit [15:0] S_COMMIT_RATE = 16'h08;
  localparam bit [15:0] S_PEAK_RATE = 16'h10;
  localparam bit [15:0] S_RESERVED_CELLS = 16'h28;
  localparam bit [15:0] S_ALPHA_SHIFT = 16'h2C;
  localparam bit [15:0] S_HELD_CAP = 16'h30;
  localparam bit [15:0] S_REORDER_EN = 16'h34;
  localparam bit [15:0] S_CLASS_QUANTUM = 16'h40;

  // Counters
  localparam bit [15:0] TX_BASE = 16'h3000;
  localparam bit [15:0] TUSER_DROPS = 16'h3800;
  localparam bit [15:0] DROP_BASE = 16'h4000;

  localparam bit [31:0] ID_VALUE = 32'h474B_544D;
  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_COMMIT_BUSY = 1;

  // Scoreboard as a port observer
  class gk_sb_observer extends gk_observer;
    gk_scoreboard sb;

    function new(gk_scoreboard sb);
      this.sb = sb;
    endfunction

    function void on_reset(longint cycle);
      sb.on_reset(cycle);
    endfunction

    function void on_ingress(gk_packet p);
      sb.on_ingress(p);
    endfunction

    function void on_egress(gk_packet p);
      sb.on_egress(p);
    endfunction

    function void on_apb(gk_apb_txn t);
      sb.on_apb(t);
    endfunction

    function void on_credit(gk_credit_txn t);
      sb.on_credit(t);
    endfunction

    function void final_check();
      sb.final_check();
    endfunction

    function int unsigned error_count();
      return sb.errors;
    endfunction
  endclass

  // Register access
  class gk_regs;
    gk_apb_master apb;

    function new(gk_apb_master apb);
      this.apb = apb;
    endfunction

    static function bit [15:0] slice_addr(int unsigned s, bit [15:0] offset);
      return SLICE_BASE + 16'(s) * SLICE_STRIDE + offset;
    endfunction

    task write(bit [15:0] addr, bit [31:0] data, bit expect_error = 0);
      bit slverr;
      apb.write(addr, data, slverr);
      if (slverr != expect_error)
        gk_log::error($sformatf("APB write %04x = %08x: pslverr %0d, expected %0d", addr, data,
                                slverr, expect_error));
    endtask

    task read(bit [15:0] addr, output bit [31:0] data, input bit expect_error = 0);
      bit slverr;
      apb.read(addr, data, slverr);
      if (slverr != expect_error)
        gk_log::error($sformatf("APB read %04x: pslverr %0d, expected %0d", addr, slverr,
                                expect_error));
    endtask

    task check(bit [15:0] addr, bit [31:0] expected, string what);
      bit [31:0] data;
      read(addr, data);
      if (data != expected)
        gk_log::error($sformatf("%s at %04x reads %08x, expected %08x", what, addr, data, expected));
    endtask

    task slice_write(int unsigned s, bit [15:0] offset, bit [31:0] data);
      write(slice_addr(s, offset), data);
    endtask

    // Poll a status bit until it reads the wanted level
    task poll(bit [15:0] addr, int unsigned bit_index, bit level, int unsigned limit = 100000);
      bit [31:0] data;
      int unsigned tries;
      tries = 0;
      do begin
        read(addr, data);
        tries++;
      end while (data[bit_index] != level && tries < limit);
      if (data[bit_index] != level)
        gk_log::error($sformatf("register %04x bit %0d stuck at %0d", addr, bit_index, !level));
    endtask

    task wait_init();
      poll(REG_STATUS, STATUS_INIT_DONE, 1);
    endtask

    // Write COMMIT and give back its access cycle. Where the block has COMMIT_DECISIONS, a
    // reader started here reads it after the switch of a recompute started by the commit, and
    // again after the latest switch the commit's set can wait for, so the scoreboard can name the
    // decision of every switch.
    task commit_write(output longint access);
      gk_apb_txn t;
      t = apb.post(1, REG_COMMIT, 1);
      wait (t.done);
      access = t.cycle;
      if (t.slverr) begin
        gk_log::error($sformatf("COMMIT write in cycle %0d refused", t.cycle));
        access = -1;
      end
`ifdef GK_HAS_COMMIT_DECISIONS
      else begin
        read_after(switch_cycle_of(t.cycle + 1) + 1);
        read_after(t.cycle + 2 * longint'(NUM_SLICES) + 10);
      end
`endif
    endtask

    task commit();
      longint access;
      commit_write(access);
      poll(REG_STATUS, STATUS_COMMIT_BUSY, 0);
    endtask

    // Read COMMIT_DECISIONS once the cycle is reached, skipped across a reset
    task read_after(longint target);
      longint resets_at;
      resets_at = apb.vif.total_cycles - apb.vif.cycle;
      fork
        begin
          bit [31:0] value;
          while (apb.vif.cycle < target && apb.vif.total_cycles - apb.vif.cycle == resets_at)
            @(posedge apb.vif.clk);
          if (apb.vif.total_cycles - apb.vif.cycle == resets_at) read(REG_COMMIT_DECISIONS, value);
        end
      join_none
    endtask

    task read_counter(bit [15:0] addr, output longint unsigned value);
      bit [31:0] low;
      bit [31:0] high;
      read(addr, low);
      read(addr + 4, high);
      value = {high, low};
    endtask

    task set_flow_cap(int unsigned flow, int unsigned cells);
      write(REG_CAP_INDEX, flow);
      write(REG_CAP_VALUE, cells);
      write(REG_CAP_CMD, 2);
      poll(REG_CAP_CMD, 0, 0);
    endtask
  endclass

  // Test base
  virtual class gk_test;
    string name;
    gk_env env;
    gk_regs regs;
    gk_ref_model model;
    gk_scoreboard sb;
    longint unsigned max_cycles = 3000000;
    bit loopback;
    bit expect_all_delivered;

    pure virtual task body();

    function void attach(gk_env env);
      this.env = env;
      regs = new(env.apb);
`ifdef GK_LOOPBACK
      loopback = 1;
`else
      // A return in cycle t reaches the credit check in t + 1, and a start leaves two cycles later
      env.meter.credit_delay = 3;
      model = new();
      sb = new(model);
      begin
        gk_sb_observer observer;
        observer = new(sb);
        env.add_observer(observer);
      end
`endif
    endfunction

    function void progress(string msg);
      $display("[%0d] %s: %s", env.vif.cycle, name, msg);
    endfunction

    // Scoreboard GPS checks and misses that a named phase check has taken
    longint gps_checks_named;
    int unsigned gps_misses_named;

    // Take the scoreboard's GPS checks since the given counts as one named figure check
    function void gps_check(string check, string phase, longint checks_before,
                            int unsigned misses_before);
      longint checks;
      int unsigned misses;
      checks = sb.gps.checks - checks_before;
      misses = sb.gps.bound_misses - misses_before;
      if (checks == 0) return;
      gk_log::check(check, misses == 0, $sformatf("%s: %0d of %0d GPS checks over %0d bytes",
                                                  phase, misses, checks, 2 * MAX_PKT_BYTES));
      gps_checks_named += checks;
      gps_misses_named += misses;
    endfunction

    // Name the short windows of the scoreboard's guarantee check
    virtual function void guarantee_checks();
      gk_log::check("guarantee", sb.guarantee.errors == 0,
                    $sformatf("%0d of %0d committed windows short", sb.guarantee.errors,
                              sb.guarantee.windows));
    endfunction

    // Name the figure misses that the scoreboard counts among its errors and give their number.
    // Called after the scoreboard's final check.
    virtual function int unsigned scoreboard_misses();
      if (sb == null) return 0;
      if (sb.gps.checks > gps_checks_named)
        gk_log::check("gps", sb.gps.bound_misses == gps_misses_named,
                      $sformatf("%0d GPS checks over %0d bytes outside the named phases",
                                sb.gps.bound_misses - gps_misses_named, 2 * MAX_PKT_BYTES));
      if (sb.guarantee.windows > 0) guarantee_checks();
      if (sb.latency.compared > 0)
        gk_log::check("latency", sb.latency.errors == 0,
                      $sformatf("%0d of %0d in-order latencies beyond the slack",
                                sb.latency.errors, sb.latency.compared));
      return sb.gps.bound_misses + sb.guarantee.errors + sb.latency.errors;
    endfunction

    // Wait out the hole timeout too, 16 ticks of 4 x 256 cycles after reset
    task drain();
      env.drain(loopback ? 2000 : 40000);
    endtask

    // Reset the block and wait for its sweep
    task bring_up();
      env.reset();
      if (!loopback) regs.wait_init();
      progress("out of reset");
    endtask

    task send_all(gk_packet packets[$]);
      foreach (packets[i]) env.source.push(packets[i]);
    endtask

    // Expected drop when a field is beyond the build
    static function void mark_tuser(gk_packet p);
      if (p.flow >= NUM_FLOWS || p.slice >= NUM_SLICES || (p.reorder_en && p.ctx >= NUM_CONTEXTS))
        if (p.expected_drop == DROP_NONE) p.expected_drop = DROP_TUSER;
    endfunction

    task load_corpus(string stem, output gk_packet packets[$]);
      gk_corpus corpus;
      string dir;
      corpus = new();
      if (!$value$plusargs("CASES=%s", dir)) dir = "dv/tests/cases";
      if (corpus.load({dir, "/", stem, ".pcap"}, {dir, "/", stem, ".txt"}) <= 0)
        gk_log::error($sformatf("corpus %s did not load", stem));
      foreach (corpus.packets[i]) begin
        corpus.packets[i].id = 100000 + i;
        mark_tuser(corpus.packets[i]);
      end
      packets = corpus.packets;
      progress($sformatf("corpus %s: %0d packets", stem, packets.size()));
    endtask

    // Stall egress, flood the given slices until the buffer is full
    task fill_buffer(int unsigned skip_slice, int unsigned len = 1024);
      gk_traffic traffic;
      int unsigned count;
      env.sink.ready_pct = 0;
      for (int unsigned s = 0; s < NUM_SLICES; s++)
        if (s != skip_slice) regs.slice_write(s, S_ALPHA_SHIFT, 3);
      regs.commit();
      traffic = new();
      traffic.len_min = len;
      traffic.len_max = len;
      traffic.num_flows = NUM_FLOWS < 4 * NUM_SLICES ? NUM_FLOWS : 4 * NUM_SLICES;
      traffic.next_id = 200000;
      count = (NUM_CELLS * CELL_BYTES / len) * 5 / 4;
      for (int unsigned i = 0; i < count; i++) begin
        gk_packet p;
        p = traffic.next();
        if (p.slice == skip_slice) p.slice = TU_SLICE_W'((skip_slice + 1) % NUM_SLICES);
        env.source.push(p);
      end
      while (!env.source.idle()) env.wait_cycles(100);
      env.wait_cycles(200);
      progress($sformatf("buffer filled with %0d offered packets, egress stalled", count));
    endtask

    // Cells of delivered packets that entered while the egress was stalled
    function int unsigned cells_entered_between(longint from_cycle, longint to_cycle,
                                               gk_packet sent[$]);
      int unsigned cells;
      cells = 0;
      foreach (sent[i])
        if (sent[i].first_cycle >= from_cycle && sent[i].first_cycle <= to_cycle)
          cells += cells_for_len(sent[i].length);
      return cells;
    endfunction

    function gk_packet make_packet(int unsigned flow, int unsigned slice, int unsigned cls,
                                   int unsigned length, int unsigned id);
      gk_packet p;
      gk_gtpu gtpu;
      p = new();
      gtpu = new();
      gtpu.teid = 32'h2000_0000 + flow;
      gtpu.build(p, length, id);
      p.flow = TU_FLOW_W'(flow);
      p.slice = TU_SLICE_W'(slice);
      p.cls = CLASS_W'(cls);
      p.expected_drop = DROP_NONE;
      return p;
    endfunction
  endclass

  // Loopback: random traffic and the APB memory
  class gk_test_loop_traffic extends gk_test;
    virtual task body();
      gk_traffic traffic;
      bit [31:0] mirror[int unsigned];
      bit [3:0] known[int unsigned];
      env.ports.in_order = 1;
      expect_all_delivered = 1;
      env.sink.ready_pct = 70;
      env.sink.run_max = 6;
      env.source.rate = 1.2;
      env.source.gap_pct = 5;
      bring_up();
      traffic = new();
      traffic.len_min = 50;
      traffic.len_max = 9216;
      traffic.reorder_pct = 50;
      for (int i = 0; i < 1500; i++) env.source.push(traffic.next());

      // Check the memory against a mirror of the bytes written
      for (int i = 0; i < 300; i++) begin
        bit [15:0] addr;
        bit [31:0] data;
        bit [3:0] strb;
        bit slverr;
        addr = 16'($urandom_range(300)) << 2;
        if ($urandom_range(1)) begin
          data = $urandom;
          strb = 4'($urandom);
          begin
            gk_apb_txn t;
            t = env.apb.post(1, addr, data, strb);
            wait (t.done);
            slverr = t.slverr;
          end
          if (addr < 1024) begin
            if (!known.exists(addr)) known[addr] = 0;
            for (int b = 0; b < 4; b++) if (strb[b]) mirror[addr][8*b+:8] = data[8*b+:8];
            known[addr] |= strb;
          end
        end else begin
          env.apb.read(addr, data, slverr);
          if (known.exists(addr))
            for (int b = 0; b < 4; b++)
              if (known[addr][b] && data[8*b+:8] != mirror[addr][8*b+:8])
                gk_log::error($sformatf("memory %04x reads %08x, mirror %08x", addr, data,
                                        mirror[addr]));
        end
        if (slverr != (addr >= 1024))
          gk_log::error($sformatf("APB %04x: pslverr %0d", addr, slverr));
      end
      progress($sformatf("APB: %0d accesses", env.apb.completed));
      drain();
    endtask
  endclass

  // Loopback: corpora replay
  class gk_test_loop_corpora extends gk_test;
    virtual task body();
      gk_packet packets[$];
      env.ports.in_order = 1;
      env.ports.ignore_expected = 1;
      expect_all_delivered = 1;
      env.credit.drain = gk_credit_model::DRAIN_FAST;
      bring_up();
      load_corpus("gtpu_good", packets);
      send_all(packets);
      load_corpus("gtpu_malformed", packets);
      foreach (packets[i]) if (packets[i].keep.size() == 0 && packets[i].length == packets[i].data.size())
        env.source.push(packets[i]);
      drain();
    endtask
  endclass

  // Loopback: resets in mid-traffic, credits and APB in cycle 0
  class gk_test_loop_reset extends gk_test;
    virtual task body();
      gk_traffic traffic;
      env.ports.in_order = 1;
      expect_all_delivered = 1;
      env.source.rate = 1.0;
      traffic = new();
      traffic.len_min = 64;
      traffic.len_max = 3000;
      for (int round = 0; round < 3; round++) begin
        gk_apb_txn t;
        env.vif.rst_n <= 0;
        t = env.apb.post(1, 16'h0010, 32'h1234_5678 + round);
        bring_up();
        wait (t.done);
        if (t.cycle > 2) gk_log::error($sformatf("APB access done at cycle %0d, not 1", t.cycle));
        for (int i = 0; i < 400; i++) env.source.push(traffic.next());
        env.wait_cycles($urandom_range(3000, 1000));
        progress($sformatf("reset %0d with %0d packets queued", round, env.source.queue.size()));
        env.source.queue.delete();
      end
      env.reset();
      for (int i = 0; i < 200; i++) env.source.push(traffic.next());
      drain();
    endtask
  endclass

  // Expected reasons of the frame builder and the corpora against the model parser
  class gk_test_gen_check extends gk_test;
    int unsigned checked;
    int unsigned mismatches;
    int unsigned per_reason[gk_drop_e];

    // Packet as the ingress monitor sees it, lanes with tkeep low removed
    function gk_packet port_view(gk_packet p);
      gk_packet v;
      v = p.copy();
      if (p.keep.size() == 0) return v;
      v.data.delete();
      foreach (p.keep[b]) for (int i = 0; i < BEAT_BYTES; i++)
        if (p.keep[b][i] && b * BEAT_BYTES + i < p.data.size()) v.data.push_back(p.data[b*BEAT_BYTES+i]);
      return v;
    endfunction

    function void check(gk_ref_model parser, gk_packet p);
      gk_packet v;
      gk_drop_e got;
      bit has_seq;
      bit [SEQ_W-1:0] seq;
      int unsigned count;
      v = port_view(p);
      got = parser.parse(v, has_seq, seq);
      count = 0;
      if (got == DROP_NONE) begin
        void'(parser.beats_bad(v, 0, 1, count));
        if (parser.beats_bad(v, 2, MAX_PKT_BEATS + 1024, count)) got = DROP_LENGTH;
      end
      checked++;
      per_reason[p.expected_drop]++;
      if (got != p.expected_drop) begin
        mismatches++;
        gk_log::error($sformatf("%s (%s): builder expects %s, model parser gives %s", p.sprint(),
                                p.tag, p.expected_drop.name(), got.name()));
      end else if (p.has_seq && got == DROP_NONE && (!has_seq || seq != p.seq)) begin
        gk_log::error($sformatf("%s: sequence number %0d read as %0d", p.sprint(), p.seq, seq));
      end
    endfunction

    virtual task body();
      gk_ref_model parser;
      gk_traffic traffic;
      gk_packet packets[$];
      parser = new();
      load_corpus("gtpu_good", packets);
      foreach (packets[i]) check(parser, packets[i]);
      load_corpus("gtpu_malformed", packets);
      foreach (packets[i]) check(parser, packets[i]);
      traffic = new();
      traffic.len_min = 50;
      traffic.len_max = MAX_PKT_BYTES;
      traffic.num_flows = NUM_FLOWS;
      traffic.reorder_pct = 20;
      traffic.malformed_pct = 60;
      for (int i = 0; i < 20000; i++) check(parser, traffic.next());
      foreach (per_reason[r]) progress($sformatf("%0d frames expected as %s", per_reason[r], r.name()));
      progress($sformatf("%0d frames checked, %0d mismatches", checked, mismatches));
    endtask
  endclass

  // Egress rate figures at 120% of line rate
  class gk_test_line_rate extends gk_test;
    int unsigned packets = 100000;
    int unsigned len_min = 78;
    int unsigned len_max = 78;
    int unsigned reorder_pct;
    int unsigned dup_pct;
    int unsigned late_pct;
    string target;
    bit expect_idle;

    virtual task body();
      gk_traffic traffic;
      int unsigned window_start;
      longint unsigned wall_start;
      max_cycles = 64'(packets) * 64'(len_max + 50) / 10 + 500000;
      env.source.rate = 1.2;
      env.credit.drain = gk_credit_model::DRAIN_LINE;
      bring_up();
      traffic = new();
      traffic.len_min = len_min;
      traffic.len_max = len_max;
      traffic.num_flows = NUM_FLOWS < 1024 ? NUM_FLOWS : 1024;
      traffic.ipv6_pct = 20;
      traffic.vlan_pct = 20;
      traffic.reorder_pct = reorder_pct;
      traffic.dup_pct = dup_pct;
      traffic.late_pct = late_pct;
      for (int unsigned i = 0; i < packets; i++) env.source.push(traffic.next());

      // Measure from the first thousand packets out until the offered load ends
      while (env.out_monitor.packets < 1000 && env.source.queue.size() != 0) env.wait_cycles(10);
      env.meter.start_window();
      window_start = env.vif.cycle;
      progress("measurement window opened");
      while (env.source.queue.size() > 100) begin
        env.wait_cycles(10000);
        progress($sformatf("%0d packets offered, %0d sent", env.in_monitor.packets,
                           env.out_monitor.packets));
      end
      env.meter.stop_window();
      drain();
      report_figures(env.meter.window_end - window_start);
    endtask

    function void report_figures(longint cycles);
      real per_dequeue;
      env.meter.evaluate();
      per_dequeue = env.meter.starts == 0 ? 0.0 :
          real'(env.meter.credit_cycles) / real'(env.meter.starts);
      $display("FIGURE %s: %0d cycles measured, %0d packets started, %0d beats", target, cycles,
               env.meter.starts, env.meter.beats);
      $display("FIGURE %s: idle egress beats while credits allow = %0d (target 0), %0d between packets, %0d inside packets",
               target, env.meter.idle_beats(), env.meter.idle_with_credit, env.meter.idle_mid_packet);
      $display("FIGURE %s: cycles per dequeue while credits allow = %0.3f (%0d cycles), longest idle run %0d, shortest transit %0d cycles",
               target, per_dequeue, env.meter.credit_cycles, env.meter.max_idle_run,
               env.meter.min_transit);
      $display("FIGURE %s: ingress tready low on %0d offered cycles, %0d packets offered, %0d sent",
               target, env.in_monitor.tready_low_cycles, env.in_monitor.packets,
               env.out_monitor.packets);
      if (expect_idle) begin
        if (env.meter.idle_beats() == 0) gk_log::error("stalls were injected and none was counted");
      end else begin
        gk_log::check("idle_beats", env.meter.idle_beats() == 0,
                      $sformatf("%0d idle egress beats while credits allowed a start",
                                env.meter.idle_beats()));
      end
    endfunction
  endclass

  // Every drop reason, with drop counters and status bits
  class gk_test_drops extends gk_test;
    function gk_packet sequenced(int unsigned seq, int unsigned id);
      gk_packet p;
      gk_gtpu gtpu;
      p = new();
      gtpu = new();
      gtpu.has_seq = 1;
      gtpu.seq = SEQ_W'(seq);
      gtpu.build(p, 300, id);
      p.flow = 1015;
      p.slice = 7;
      p.cls = 2;
      p.ctx = 40;
      p.reorder_en = 1;
      return p;
    endfunction

    // FLOW_CAP on slice 6, BUFFER on slice 5, DUPLICATE and LATE on slice 7
    task admission_and_order_drops(ref int unsigned expected[int unsigned][int unsigned]);
      int unsigned offered;
      int unsigned delivered;
      int unsigned sent_before;
      gk_packet p;
      progress("admission and reorder drops");
      env.sink.ready_pct = 0;
      regs.set_flow_cap(1010, 2);
      for (int i = 0; i < 3; i++) begin
        p = make_packet(1010, 6, 2, 200, 1100 + i);
        if (i == 2) p.expected_drop = DROP_FLOW_CAP;
        env.source.push(p);
      end
      regs.slice_write(5, S_ALPHA_SHIFT, 3'b101);
      regs.commit();
      offered = (NUM_CELLS / 9) / 36 + 12;
      for (int unsigned i = 0; i < offered; i++) begin
        p = make_packet(1011 + i % 4, 5, 3, MAX_PKT_BYTES, 1200 + i);
        p.may_drop = 1;
        env.source.push(p);
      end
      env.source.push(sequenced(100, 1300));
      env.source.push(sequenced(101, 1301));
      p = sequenced(101, 1302);
      p.expected_drop = DROP_DUPLICATE;
      env.source.push(p);
      p = sequenced(16'hFC00, 1303);
      p.expected_drop = DROP_LATE;
      env.source.push(p);
      while (!env.source.idle()) env.wait_cycles(100);
      env.wait_cycles(500);
      sent_before = env.ports.delivered.size();
      env.sink.ready_pct = 100;
      drain();

      // Admission drops are the packets that did not come out
      delivered = 0;
      for (int unsigned i = sent_before; i < env.ports.delivered.size(); i++)
        if (env.ports.delivered[i].slice == 5) delivered++;
      progress($sformatf("slice 5: %0d of %0d jumbo packets out", delivered, offered));
      if (delivered == offered) gk_log::error("no BUFFER drop on slice 5 with alpha 1/8");
      expected[5][DROP_BUFFER] += offered - delivered;
      expected[6][DROP_FLOW_CAP] += 1;
      expected[7][DROP_DUPLICATE] += 1;
      expected[7][DROP_LATE] += 1;
      regs.slice_write(5, S_ALPHA_SHIFT, 0);
      regs.commit();
    endtask

    // One-beat packet of 60 bytes, sequenced on a context or with a broken UDP port
    function gk_packet short_packet(int unsigned flow, int unsigned slice, int unsigned id,
                                    int ctx = -1, int unsigned seq = 0);
      gk_packet p;
      gk_gtpu gtpu;
      p = new();
      gtpu = new();
      gtpu.has_seq = ctx >= 0;
      gtpu.seq = SEQ_W'(seq);
      gtpu.build(p, 60, id);
      p.flow = TU_FLOW_W'(flow);
      p.slice = TU_SLICE_W'(slice);
      p.cls = 2;
      p.ctx = ctx >= 0 ? TU_CTX_W'(ctx) : '0;
      p.reorder_en = ctx >= 0;
      if (ctx < 0) begin
        gtpu.corrupt(p, FAULT_UDP_PORT);
        p.expected_drop = DROP_UDP;
      end
      return p;
    endfunction

    // Back the drop event FIFO up with DUPLICATE drops from the reorder engine and UDP drops
    // from the ingress in the same cycles, and read both counters while the events wait
    task drop_fifo_backlog(ref int unsigned expected[int unsigned][int unsigned]);
      int unsigned reads;
      int unsigned exact_before;
      int unsigned checks_before;
      longint start;
      gk_packet p;
      progress("drop counters read while the drop event FIFO is backed up");
      env.source.rate = 0.0;
      env.source.gap_pct = 0;
      env.source.push(short_packet(1016, 7, 1400, 41, 500));
      for (int unsigned i = 0; i < 48; i++) begin
        p = short_packet(1016, 7, 1401 + i, 41, 500);
        p.expected_drop = DROP_DUPLICATE;
        env.source.push(p);
      end
      for (int unsigned i = 0; i < 48; i++) env.source.push(short_packet(1017, 6, 1450 + i));
      expected[7][DROP_DUPLICATE] += 48;
      expected[6][DROP_UDP] += 48;

      // Read low words back to back from the first DUPLICATE drops on
      start = env.vif.cycle;
      while (env.vif.cycle < start + 100) env.wait_cycles(1);
      exact_before = sb.model.counter_exact;
      checks_before = sb.model.counter_checks;
      reads = 0;
      while (env.vif.cycle < start + 360) begin
        bit [31:0] value;
        regs.read(DROP_BASE + 16'(reads % 2 == 0 ? 7 * 'h80 + DROP_DUPLICATE * 8 :
                                  6 * 'h80 + DROP_UDP * 8), value);
        reads++;
      end
      env.source.rate = 0.5;
      env.source.gap_pct = 3;
      drain();
      $display("FIGURE tb-drops: %0d drop counter reads during the backlog, %0d exact, longest wait of an event in the drop FIFO %0d cycles",
               sb.model.counter_checks - checks_before, sb.model.counter_exact - exact_before,
               sb.model.drop_fifo_peak);
      if (sb.model.drop_fifo_peak < 4)
        gk_log::error($sformatf("no drop event waited more than %0d cycles, no backlog to check",
                                sb.model.drop_fifo_peak));
      if (sb.model.counter_exact - exact_before < reads / 2)
        gk_log::error($sformatf("only %0d of %0d counter reads had an exact expected value",
                                sb.model.counter_exact - exact_before, reads));
    endtask

    // Commits land in a stream of one-beat packets, so requests fall due in the admission pause
    // and the slots behind them catch up. The UDP counter is read while their drop events leave.
    task pause_outcomes(ref int unsigned expected[int unsigned][int unsigned]);
      int unsigned exact_before;
      int unsigned checks_before;
      progress("drop events of decision slots delayed by a commit pause");
      env.source.rate = 0.0;
      env.source.gap_pct = 0;
      exact_before = sb.model.counter_exact;
      checks_before = sb.model.counter_checks;
      for (int unsigned trial = 0; trial < 6; trial++) begin
        int unsigned seen;
        seen = env.in_monitor.packets;
        for (int unsigned i = 0; i < 12; i++) begin
          if (i % 2 == 0) env.source.push(make_packet(1018, 4, 2, 60, 1600 + 20 * trial + i));
          else env.source.push(short_packet(1019, 6, 1600 + 20 * trial + i));
        end
        expected[6][DROP_UDP] += 6;
        while (env.in_monitor.packets < seen + 3) env.wait_cycles(1);
        begin
          longint access;
          regs.commit_write(access);
        end
        env.wait_cycles(trial);
        for (int unsigned k = 0; k < 5; k++) begin
          bit [31:0] value;
          regs.read(DROP_BASE + 16'(6 * 'h80 + DROP_UDP * 8), value);
        end
        regs.poll(REG_STATUS, STATUS_COMMIT_BUSY, 0);
        while (!env.source.idle()) env.wait_cycles(10);
        env.wait_cycles(200);
      end
      env.source.rate = 0.5;
      env.source.gap_pct = 3;
      $display("FIGURE tb-drops: %0d drop counter reads behind commit pauses, %0d exact",
               sb.model.counter_checks - checks_before, sb.model.counter_exact - exact_before);
      if (sb.model.counter_exact - exact_before < 15)
        gk_log::error($sformatf("only %0d of 30 counter reads behind a pause had an exact expected value",
                                sb.model.counter_exact - exact_before));
    endtask

    virtual task body();
      gk_packet good[$];
      gk_packet bad[$];
      int unsigned expected[int unsigned][int unsigned];
      int unsigned tuser_expected;
      bit [31:0] status;
      expect_all_delivered = 1;
      env.source.rate = 0.5;
      bring_up();
      regs.write(REG_INT_ENABLE, 32'h7ffe);
      load_corpus("gtpu_good", good);
      load_corpus("gtpu_malformed", bad);
      send_all(good);
      send_all(bad);
      drain();
      admission_and_order_drops(expected);
      drop_fifo_backlog(expected);
      pause_outcomes(expected);

      // Count the expected drops per slice and reason
      tuser_expected = 0;
      foreach (bad[i]) begin
        if (bad[i].expected_drop == DROP_TUSER) tuser_expected++;
        else if (bad[i].expected_drop != DROP_NONE)
          expected[bad[i].slice][bad[i].expected_drop]++;
      end
      foreach (good[i]) if (good[i].expected_drop == DROP_TUSER) tuser_expected++;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        for (int unsigned r = DROP_ETH; r <= DROP_LATE; r++) begin
          longint unsigned count;
          int unsigned want;
          if (r == DROP_TUSER) continue;
          want = expected.exists(s) && expected[s].exists(r) ? expected[s][r] : 0;
          if (want == 0 && !(s < 2 || (expected.exists(s)))) continue;
          regs.read_counter(DROP_BASE + 16'(s * 'h80 + r * 8), count);
          if (count != want)
            gk_log::error($sformatf("slice %0d drop counter %s reads %0d, expected %0d", s,
                                    gk_drop_e'(r), count, want));
        end
      end
      begin
        longint unsigned count;
        regs.read_counter(TUSER_DROPS, count);
        if (count != tuser_expected)
          gk_log::error($sformatf("TUSER_DROPS reads %0d, expected %0d", count, tuser_expected));
      end

      // Every reason seen must have set its status bit and the interrupt
      regs.read(REG_INT_STATUS, status);
      foreach (bad[i]) if (bad[i].expected_drop != DROP_NONE && !status[bad[i].expected_drop])
        gk_log::error($sformatf("INT_STATUS %08x lacks bit %0d", status, bad[i].expected_drop));
      for (int r = DROP_FLOW_CAP; r <= DROP_LATE; r++)
        if (!status[r]) gk_log::error($sformatf("INT_STATUS %08x lacks bit %0d", status, r));
      if (!env.vif.irq) gk_log::error("irq_o low with enabled status bits set");
      regs.write(REG_INT_STATUS, status);
      regs.write(REG_INT_ENABLE, 0);
      env.wait_cycles(4);
      if (env.vif.irq) gk_log::error("irq_o high after clearing INT_ENABLE");
      progress($sformatf("checked drop counters, %0d TUSER drops", tuser_expected));
    endtask
  endclass

  // Register map, refusals and strobes
  class gk_test_regs extends gk_test;
    virtual task body();
      bit [31:0] data;
      bring_up();
      regs.check(REG_ID, ID_VALUE, "ID");
      regs.check(REG_VERSION, 32'h0001_0000, "VERSION");
      regs.check(REG_BUILD0, {16'(NUM_FLOWS), 16'(NUM_SLICES)}, "BUILD0");
      regs.check(REG_BUILD1, {16'(NUM_CELLS), 16'(NUM_CONTEXTS)}, "BUILD1");
      regs.write(REG_SCRATCH, 32'hA5A5_5A5A);
      env.apb.write(REG_SCRATCH, 32'h1122_3344, data[0]);
      regs.check(REG_SCRATCH, 32'h1122_3344, "SCRATCH");
      begin
        gk_apb_txn t;
        t = env.apb.post(1, REG_SCRATCH, 32'hFFEE_DDCC, 4'b0101);
        wait (t.done);
      end
      regs.check(REG_SCRATCH, 32'h11EE_33CC, "SCRATCH after a strobed write");
      regs.write(REG_ID, 0, 1);
`ifdef GK_HAS_COMMIT_DECISIONS
      regs.write(REG_COMMIT_DECISIONS, 32'h1234, 1);
      regs.check(REG_COMMIT_DECISIONS, 0, "COMMIT_DECISIONS before the first commit");
`else
      regs.read(16'h001C, data, 1);
`endif
      regs.read(16'h0030, data, 1);
      regs.write(regs.slice_addr(0, S_INV_WEIGHT), 0, 1);
      regs.write(REG_FLOW_QUANTUM, 9215, 1);
      regs.write(regs.slice_addr(1, S_CLASS_QUANTUM), 1500, 1);
      regs.write(regs.slice_addr(2, S_ALPHA_SHIFT), 4, 1);
      regs.write(regs.slice_addr(3, S_RESERVED_CELLS), NUM_CELLS + 1, 1);
      regs.write(REG_TICK_FACTOR, 0, 1);
      regs.write(REG_CAP_INDEX, NUM_FLOWS, 1);
      regs.read(regs.slice_addr(0, 16'h38), data, 1);
      regs.read(regs.slice_addr(NUM_SLICES, 0), data, NUM_SLICES < 64);
      regs.check(regs.slice_addr(0, S_INV_WEIGHT), INV_WEIGHT_RESET,
                 "INV_WEIGHT after a refused write");
      regs.check(REG_FLOW_QUANTUM, 9216, "FLOW_QUANTUM after a refused write");
      regs.check(regs.slice_addr(2, S_ALPHA_SHIFT), 0, "ALPHA_SHIFT after a refused write");
      regs.check(regs.slice_addr(0, S_HELD_CAP), NUM_CELLS, "HELD_CAP reset value");
      regs.check(regs.slice_addr(0, S_REORDER_EN), 1, "REORDER_EN reset value");
      regs.check(regs.slice_addr(0, S_PEAK_RATE), 32'h8000_0000, "PEAK_RATE reset value");
      regs.write(regs.slice_addr(5, S_INV_WEIGHT), INV_WEIGHT_MIN - 1, 1);
      regs.write(regs.slice_addr(5, S_INV_WEIGHT), INV_WEIGHT_MIN);
      regs.commit();
      regs.check(regs.slice_addr(5, S_INV_WEIGHT), INV_WEIGHT_MIN, "INV_WEIGHT after commit");
      progress("register map checked");
    endtask
  endclass

  // Largest packet, and one byte past it
  class gk_test_jumbo extends gk_test;
    virtual task body();
      expect_all_delivered = 1;
      bring_up();
      for (int i = 0; i < 12; i++) begin
        gk_packet p;
        gk_gtpu gtpu;
        p = new();
        gtpu = new();
        gtpu.ipv6 = i[0];
        gtpu.vlan = i[1];
        gtpu.has_seq = i[2];
        gtpu.build(p, MAX_PKT_BYTES, 300 + i);
        p.flow = TU_FLOW_W'(i);
        p.slice = TU_SLICE_W'(i % NUM_SLICES);
        p.cls = CLASS_W'(i % 8);
        env.source.push(p);
        if (i % 4 == 3) begin
          p = new();
          gtpu.build(p, MAX_PKT_BYTES + 1, 400 + i);
          p.flow = TU_FLOW_W'(i);
          p.slice = TU_SLICE_W'(i % NUM_SLICES);
          p.expected_drop = DROP_LENGTH;
          env.source.push(p);
        end
      end
      drain();
    endtask
  endclass

  // Random traffic under a chosen egress and credit regime
  class gk_test_random extends gk_test;
    int unsigned packets = 3000;
    real rate = 0.4;
    int unsigned ready_pct = 100;
    int unsigned run_max = 1;
    int unsigned max_units = 255;
    int unsigned burst;
    int unsigned reorder_pct = 30;
    int unsigned reorder_flows = 8;
    int unsigned reorder_share = 30;
    int unsigned displace_pct = 20;
    int unsigned displace_max = 3;
    int unsigned malformed_pct;
    bit corpora;
    bit all_delivered = 1;

    virtual task body();
      gk_traffic traffic;
      gk_packet good[$];
      gk_packet bad[$];
      expect_all_delivered = all_delivered;
      env.source.rate = rate;
      env.source.gap_pct = 3;
      env.sink.ready_pct = ready_pct;
      env.sink.run_max = run_max;
      env.credit.max_units = max_units;
      env.credit.burst = burst;
      bring_up();
      traffic = new();
      traffic.len_min = 50;
      traffic.len_max = 2000;
      traffic.num_flows = NUM_FLOWS < 256 ? NUM_FLOWS : 256;
      traffic.reorder_pct = reorder_pct;
      traffic.reorder_flows = reorder_flows;
      traffic.reorder_share = reorder_share;
      traffic.displace_pct = displace_pct;
      traffic.displace_max = displace_max;
      traffic.malformed_pct = malformed_pct;
      if (corpora) begin
        load_corpus("gtpu_good", good);
        load_corpus("gtpu_malformed", bad);
      end
      for (int unsigned i = 0; i < packets; i++) begin
        env.source.push(traffic.next());
        if (corpora && i % 10 == 0 && bad.size() != 0) env.source.push(bad.pop_front());
        if (corpora && i % 10 == 5 && good.size() != 0) env.source.push(good.pop_front());
        if (i % 500 == 499) progress($sformatf("%0d packets queued", i + 1));
      end
      begin
        gk_packet rest[$];
        traffic.flush(rest);
        send_all(rest);
      end
      drain();
    endtask
  endclass

  // Resets in mid-traffic
  class gk_test_reset_mid extends gk_test;
    virtual task body();
      gk_traffic traffic;
      expect_all_delivered = 1;
      env.source.rate = 0.9;
      env.sink.ready_pct = 80;
      traffic = new();
      traffic.len_min = 64;
      traffic.len_max = 4000;
      traffic.reorder_pct = 30;
      bring_up();
      for (int round = 0; round < 3; round++) begin
        for (int i = 0; i < 600; i++) env.source.push(traffic.next());
        env.wait_cycles($urandom_range(6000, 2000));
        progress($sformatf("reset %0d in traffic, %0d packets dropped from the queue", round,
                           env.source.queue.size()));
        env.source.queue.delete();
        bring_up();
      end
      for (int i = 0; i < 400; i++) env.source.push(traffic.next());
      drain();
    endtask
  endclass

  // Credit return and APB access in the first cycle after reset
  class gk_test_reset_first extends gk_test;
    virtual task body();
      gk_traffic traffic;
      expect_all_delivered = 1;
      traffic = new();
      traffic.len_min = 64;
      traffic.len_max = 1500;
      for (int round = 0; round < 3; round++) begin
        gk_apb_txn t;
        env.credit.pool = 200 + round;
        env.vif.rst_n <= 0;
        t = env.apb.post(round == 1, round == 1 ? REG_SCRATCH : REG_ID, 32'hC0DE_0000 + round);
        env.reset();
        wait (t.done);
        if (t.cycle > 1)
          gk_log::error($sformatf("APB access in cycle 0 finished in cycle %0d", t.cycle));
        if (t.slverr || (!t.write && t.rdata != ID_VALUE))
          gk_log::error($sformatf("APB access in cycle 0: pslverr %0d, data %08x", t.slverr,
                                  t.rdata));
        if (env.credit.first_transfer_cycle != 0 || env.meter.credits != env.credit.pool)
          gk_log::error($sformatf("credit return expected in cycle 0, first seen in cycle %0d",
                                  env.credit.first_transfer_cycle));
        regs.wait_init();
        if (round == 1) regs.check(REG_SCRATCH, 32'hC0DE_0001, "SCRATCH written in cycle 0");

        // Send traffic on the credits returned in cycle 0
        for (int i = 0; i < 30; i++) env.source.push(traffic.next());
        env.wait_cycles(5000);
        progress($sformatf("round %0d: %0d packets out", round, env.out_monitor.packets));
      end
      env.reset();
      for (int i = 0; i < 100; i++) env.source.push(traffic.next());
      drain();
    endtask
  endclass

  // Overlong frame on an idle slice's reservation with a full buffer
  class gk_test_overlong extends gk_test;
    virtual task body();
      longint stall_start;
      longint stall_end;
      int unsigned reserved;
      int unsigned cells;
      int unsigned burst_out;
      gk_packet p;
      reserved = 8;
      bring_up();
      regs.slice_write(1, S_RESERVED_CELLS, reserved);
      regs.commit();
      stall_start = env.vif.cycle;
      fill_buffer(1);

      // Headers and tuser agree on 200 bytes, so one cell is admitted, then the frame runs on
      p = make_packet(1001, 1, 2, 200, 500);
      while (p.data.size() < MAX_PKT_BYTES) p.data.push_back(8'($urandom));
      p.expected_drop = DROP_LENGTH;
      env.source.push(p);
      for (int i = 0; i < reserved; i++) env.source.push(make_packet(1002, 1, 2, 200, 600 + i));
      while (!env.source.idle()) env.wait_cycles(10);
      env.wait_cycles(200);
      stall_end = env.vif.cycle;
      progress("overlong frame and reservation burst offered");
      env.sink.ready_pct = 100;
      drain();
      cells = cells_entered_between(stall_start, stall_end, env.ports.delivered);
      burst_out = 0;
      foreach (env.ports.delivered[i]) if (env.ports.delivered[i].flow == 1002) burst_out++;
      progress($sformatf("%0d cells admitted while stalled, %0d of %0d burst packets out", cells,
                         burst_out, reserved));
      if (cells > NUM_CELLS)
        gk_log::error($sformatf("%0d cells admitted with the egress stalled, buffer has %0d",
                                cells, NUM_CELLS));
      if (burst_out != reserved)
        gk_log::error($sformatf("idle slice got %0d of its %0d reserved cells", burst_out,
                                reserved));
    endtask
  endclass

  // Reservation raised while the shared pool is full
  class gk_test_raise_reserve extends gk_test;
    virtual task body();
      longint stall_start;
      longint stall_end;
      int unsigned cells;
      int unsigned slice;
      slice = NUM_SLICES - 1;
      bring_up();
      stall_start = env.vif.cycle;
      fill_buffer(slice);
      regs.slice_write(slice, S_RESERVED_CELLS, 192 < NUM_CELLS / 4 ? 192 : NUM_CELLS / 4);
      regs.commit();
      progress("reservation raised on a full buffer");
      for (int i = 0; i < 192; i++) begin
        gk_packet p;
        p = make_packet(1004, slice, 3, 256, 700 + i);
        p.may_drop = 1;
        env.source.push(p);
      end

      // Release the egress once the burst is in or the ingress has stopped for want of cells
      for (int i = 0; i < 100 && !env.source.idle(); i++) env.wait_cycles(100);
      env.wait_cycles(200);
      stall_end = env.vif.cycle;
      progress($sformatf("egress released with %0d burst packets still waiting",
                         env.source.queue.size()));
      env.sink.ready_pct = 100;
      drain();
      cells = cells_entered_between(stall_start, stall_end, env.ports.delivered);
      progress($sformatf("%0d cells admitted with the egress stalled", cells));
      if (cells > NUM_CELLS)
        gk_log::error($sformatf("%0d cells admitted with the egress stalled, buffer has %0d",
                                cells, NUM_CELLS));
    endtask
  endclass

  // An idle slice's reservation stays usable on a full buffer
  class gk_test_full_reserve extends gk_test;
    virtual task body();
      int unsigned reserved;
      int unsigned burst_out;
      reserved = 64;
      bring_up();
      regs.slice_write(2, S_RESERVED_CELLS, reserved);
      regs.commit();
      fill_buffer(2);
      for (int i = 0; i < reserved / 2; i++) env.source.push(make_packet(1003, 2, 4, 512, 800 + i));
      while (!env.source.idle()) env.wait_cycles(10);
      env.wait_cycles(200);
      env.sink.ready_pct = 100;
      drain();
      burst_out = 0;
      foreach (env.ports.delivered[i]) if (env.ports.delivered[i].flow == 1003) burst_out++;
      progress($sformatf("%0d of %0d reserved-cell packets out", burst_out, reserved / 2));
      if (burst_out != reserved / 2)
        gk_log::error($sformatf("idle slice got %0d of %0d packets on its reservation",
                                burst_out, reserved / 2));
    endtask
  endclass

  // Long packet then 3-beat packets at line-rate credits
  class gk_test_long_short extends gk_test_line_rate;
    virtual task body();
      longint window_start;
      env.source.rate = 1.2;
      bring_up();
      for (int i = 0; i < 2000; i++) begin
        env.source.push(make_packet(1005, 0, 2, 1500, 900 + 4 * i));
        for (int k = 1; k < 4; k++) env.source.push(make_packet(1005, 0, 2, 150, 900 + 4 * i + k));
      end
      while (env.out_monitor.packets < 100) env.wait_cycles(10);
      env.meter.start_window();
      window_start = env.vif.cycle;
      while (env.source.queue.size() > 50) env.wait_cycles(1000);
      env.meter.stop_window();
      drain();
      report_figures(env.meter.window_end - window_start);
    endtask
  endclass

  `include "gk_usecase_tests.svh"
  `include "gk_sched_tests.svh"
  `include "gk_reorder_tests.svh"
  `include "gk_window_tests.svh"
  `include "gk_arrival_tests.svh"
  `include "gk_class_tests.svh"
  `include "gk_timer_tests.svh"
  `include "gk_credit_tests.svh"
  `include "gk_queue_tests.svh"
  `include "gk_shaper_tests.svh"

  // Test selection and result
  class gk_test_runner;
    gk_vif vif;

    function new(gk_vif vif);
      this.vif = vif;
    endfunction

    function gk_test create(string name);
      gk_test_line_rate line;
      gk_test_random random;
      case (name)
        "loop_traffic": begin gk_test_loop_traffic t = new(); return t; end
        "loop_corpora": begin gk_test_loop_corpora t = new(); return t; end
        "loop_reset": begin gk_test_loop_reset t = new(); return t; end
        "loop_meter": begin
          line = new();
          line.packets = 20000;
          line.target = "tb-loop_meter";
          return line;
        end
        "loop_meter_stall": begin
          line = new();
          line.packets = 5000;
          line.expect_idle = 1;
          line.target = "tb-loop_meter_stall";
          return line;
        end
        "gen_check": begin gk_test_gen_check t = new(); return t; end
        "drops": begin gk_test_drops t = new(); return t; end
        "regs": begin gk_test_regs t = new(); return t; end
        "jumbo": begin gk_test_jumbo t = new(); return t; end
        "backpressure": begin
          random = new();
          random.ready_pct = 35;
          random.run_max = 24;
          random.rate = 0.25;
          return random;
        end
        "credit_single": begin
          random = new();
          random.max_units = 1;
          random.rate = 0.6;
          return random;
        end
        "credit_burst": begin
          random = new();
          random.burst = 64;
          random.rate = 0.6;
          return random;
        end
        "regress": begin
          random = new();
          random.ready_pct = 80;
          random.run_max = 4;
          random.rate = 0.5;
          random.corpora = 1;
          random.malformed_pct = 5;
          random.packets = 2000;
          return random;
        end
        "reorder_slow": begin
          random = new();
          random.rate = 0.5;
          random.reorder_flows = 48;
          random.reorder_share = 0;
          random.displace_pct = 10;
          random.displace_max = 8;
          random.all_delivered = 0;
          return random;
        end
        "reset_mid": begin gk_test_reset_mid t = new(); return t; end
        "reset_first": begin gk_test_reset_first t = new(); return t; end
        "overlong_reserve": begin gk_test_overlong t = new(); return t; end
        "raise_reserve": begin gk_test_raise_reserve t = new(); return t; end
        "full_reserve": begin gk_test_full_reserve t = new(); return t; end
        "long_short": begin
          gk_test_long_short t = new();
          t.target = "tb-long_short";
          return t;
        end
        "uc1_78": begin
          line = new();
          line.target = "tb-uc1_78";
          return line;
        end
        "uc1_imix": begin
          line = new();
          line.len_max = 1518;
          line.target = "tb-uc1_imix";
          return line;
        end
        "uc1_dup": begin
          line = new();
          line.len_max = 1518;
          line.reorder_pct = 60;
          line.dup_pct = 3;
          line.late_pct = 2;
          line.target = "tb-uc1_dup";
          return line;
        end
        default: begin
          gk_test t;
          t = usecase_test(name);
          if (t == null) t = sched_test(name);
          if (t == null) t = reorder_test(name);
          if (t == null) t = window_test(name);
          if (t == null) t = arrival_test(name);
          if (t == null) t = class_test(name);
          if (t == null) t = timer_test(name);
          if (t == null) t = credit_test(name);
          if (t == null) t = queue_test(name);
          if (t == null) t = shaper_test(name);
          return t;
        end
      endcase
    endfunction

    task run();
      string name;
      gk_test test;
      gk_env env;
      int unsigned failures;
      int unsigned figure_misses;
      bit ended;
      string made;
      string missed;
      string ending;
      if (!$value$plusargs("TEST=%s", name)) name = "regress";
      if ($test$plusargs("VERBOSE")) gk_log::verbose = 1;
      test = create(name);
      if (test == null) begin
        $display("TEST %s FAILED: no such test", name);
        $finish;
      end
      test.name = name;
      env = new(vif);
      test.attach(env);
      begin
        string prefix;
        if ($value$plusargs("CAPTURE=%s", prefix)) env.capture(prefix);
      end
      $display("[0] %s: starting, %0d slices, %0d flows, %0d contexts, %0d cells", name,
               NUM_SLICES, NUM_FLOWS, NUM_CONTEXTS, NUM_CELLS);
      env.start();
      ended = 0;
      fork
        begin
          test.body();
          ended = 1;
        end
        begin
          wait (vif.total_cycles >= test.max_cycles);
          gk_log::error($sformatf("watchdog: %0d cycles passed", test.max_cycles));
        end
      join_any
      disable fork;

      // Close with the observers' own checks, less the figure misses of the scoreboard
      if (test.expect_all_delivered) void'(env.ports.undelivered(1));
      env.final_checks();
      failures = gk_log::errors;
      foreach (env.observers[i]) failures += env.observers[i].error_count();
      failures -= test.scoreboard_misses();
      $display("[%0d] %s: %0d packets in, %0d out, %0d credit units returned, %0d APB accesses",
               vif.cycle, name, env.in_monitor.packets, env.out_monitor.packets,
               env.credit.returned, env.apb.completed);

      // Report the missed figure checks apart from every other error
      made = "";
      missed = "";
      foreach (gk_log::checks[figure_name]) made = {made, " ", figure_name};
      foreach (gk_log::misses[figure_name]) missed = {missed, " ", figure_name};
      if (made == "") made = " none";
      if (missed == "") missed = " none";
      ending = "ended normally";
      if (!ended) ending = "stopped by the watchdog";
      figure_misses = gk_log::misses.size();
      $display("RESULT %s: %s, %0d other errors, figure checks:%s, missed:%s", name, ending,
               failures, made, missed);
      if (failures == 0 && figure_misses == 0) $display("TEST %s PASSED", name);
      else $display("TEST %s FAILED: %0d errors, %0d figure checks missed", name, failures,
                    figure_misses);
      $finish;
    endtask
  endclass

endpackage
