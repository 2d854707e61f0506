// Admission, interrupt and register access tests

  localparam bit [15:0] REG_FREE_CELLS = 16'h002C;
  localparam int unsigned STATUS_CAP_BUSY = 2;
  localparam int unsigned INT_CREDIT_OVERFLOW = 12;
  localparam int unsigned INT_INIT_DONE = 13;
  localparam int unsigned INT_COMMIT_DONE = 14;
  localparam int unsigned CREDIT_MAX = 65535;
  localparam int unsigned INGRESS_SPARE_CELLS = 16;

  // APB transfers driven in chosen cycles, for the rules that name a setup cycle. The master's
  // queue must be empty, and no commit reader may be pending.
  class gk_apb_direct;
    gk_env env;
    gk_vif vif;

    function new(gk_env env);
      this.env = env;
      vif = env.vif;
    endfunction

    // Return at the edge that ends the given cycle, with the master idle
    task edge_ending(longint cycle);
      @(posedge vif.clk);
      while (env.apb.queue.size() != 0 || vif.psel || vif.cycle < cycle) @(posedge vif.clk);
    endtask

    // Drive a transfer whose setup cycle starts at the current edge. Called again at once, the
    // next setup follows the access cycle with no idle cycle.
    task access(gk_apb_txn t, bit credit_in_access = 0);
      longint setup;
      int unsigned waits;
      vif.psel <= 1;
      vif.penable <= 0;
      vif.pwrite <= t.write;
      vif.paddr <= t.addr;
      vif.pwdata <= t.write ? t.wdata : 32'($urandom);
      vif.pstrb <= t.write ? t.strb : 4'h0;
      vif.pprot <= 3'($urandom);

      // Offer one credit unit for the access cycle. The credit model decides at the edge that
      // ends the setup cycle, so the unit is added in the middle of the setup cycle.
      @(negedge vif.clk);
      setup = vif.cycle;
      if (credit_in_access) env.credit.pending += 1;
      @(posedge vif.clk);
      vif.penable <= 1;
      waits = 0;
      do begin
        @(posedge vif.clk);
        waits++;
      end while (!vif.pready && waits < 1000);
      if (!vif.pready) gk_log::error($sformatf("APB access to %04x got no pready", t.addr));
      t.rdata = vif.prdata;
      t.slverr = vif.pslverr;
      t.cycle = vif.cycle;
      t.wait_states = waits - 1;
      t.done = 1;
      vif.psel <= 0;
      vif.penable <= 0;
      if (t.cycle != setup + 1 + t.wait_states)
        gk_log::error($sformatf("APB access to %04x: setup %0d and access %0d do not match", t.addr,
                                setup, t.cycle));
      env.apb.completed++;
      foreach (env.apb.observers[i]) env.apb.observers[i].on_apb(t);
    endtask

    task write(bit [15:0] addr, bit [31:0] data, output gk_apb_txn t, input bit [3:0] strb = 4'hf,
               input bit credit_in_access = 0);
      t = new();
      t.write = 1;
      t.addr = addr;
      t.wdata = data;
      t.strb = strb;
      access(t, credit_in_access);
    endtask

    task read(bit [15:0] addr, output gk_apb_txn t);
      t = new();
      t.write = 0;
      t.addr = addr;
      t.strb = 0;
      access(t);
    endtask
  endclass

  // Credit counter from the returns seen at the port. Debits are left out, so the count holds
  // only while no packet has started since the last reset.
  class gk_credit_probe extends gk_observer;
    longint unsigned counter;
    int unsigned overflows;
    longint first_overflow = -1;
    longint last_overflow = -1;

    function void on_reset(longint cycle);
      counter = 0;
      overflows = 0;
      first_overflow = -1;
      last_overflow = -1;
    endfunction

    function void on_credit(gk_credit_txn t);
      counter += t.units;
      if (counter > CREDIT_MAX) begin
        counter = CREDIT_MAX;
        overflows++;
        if (first_overflow < 0) first_overflow = t.cycle;
        last_overflow = t.cycle;
      end
    endfunction

    function void on_ingress(gk_packet p);
    endfunction

    function void on_egress(gk_packet p);
    endfunction

    function void on_apb(gk_apb_txn t);
    endfunction

    function void final_check();
    endfunction

    function int unsigned error_count();
      return 0;
    endfunction
  endclass

  // Dynamic threshold for every alpha at once, reserved cells below the shared pool, flow caps
  // against a full buffer, and the drop counters of both refusal reasons
  class gk_test_admit_alpha extends gk_test;
    int unsigned next_id = 2000000;
    int unsigned offered[int unsigned];
    int unsigned reserved;
    int unsigned capped_flow;
    int unsigned lowered_flow;
    int unsigned weight[8];
    int unsigned weight_total;

    static function int unsigned flow_of(int unsigned s, int unsigned k);
      return 300 + 4 * s + k;
    endfunction

    // Round 0 gives slices 0 to 6 alpha 1/8 up to 8, round 1 the reverse. A slice is offered
    // packets in proportion to its alpha, at least a quarter of an alpha-1 slice's share, so
    // that every slice reaches its threshold.
    task configure(int unsigned round);
      weight_total = 0;
      for (int s = 0; s < 7; s++) begin
        int k;
        k = round == 0 ? s - 3 : 3 - s;
        regs.slice_write(s, S_ALPHA_SHIFT, 32'(3'(k)));
        weight[s] = k < -1 ? 4 : 1 << (k + 3);
        weight_total += weight[s];
      end
      weight[7] = 8;
      weight_total += weight[7];
      regs.slice_write(7, S_RESERVED_CELLS, reserved);
      regs.slice_write(7, S_ALPHA_SHIFT, round == 0 ? 0 : 32'(3'(-1)));
      regs.commit();
      progress($sformatf("round %0d: alpha shifts %s on slices 0 to 6, slice 7 reserves %0d cells",
                         round, round == 0 ? "-3 to 3" : "3 to -3", reserved));
    endtask

    function gk_packet next_packet(int unsigned s);
      gk_packet p;
      int unsigned k;
      int unsigned lengths[5] = '{150, 400, 700, 1000, 2000};
      k = $urandom_range(3);
      p = make_packet(flow_of(s, k), s, 2 + k, lengths[$urandom_range(4)], next_id++);
      p.may_drop = 1;
      offered[s]++;
      return p;
    endfunction

    task offer(int unsigned count);
      for (int unsigned i = 0; i < count; i++) begin
        int unsigned pick;
        int unsigned s;
        pick = $urandom_range(weight_total - 1);
        s = 0;
        while (pick >= weight[s]) begin
          pick -= weight[s];
          s++;
        end
        env.source.push(next_packet(s));
      end
    endtask

    static function int unsigned count_of(int unsigned counts[int unsigned], int unsigned key);
      return counts.exists(key) ? counts[key] : 0;
    endfunction

    task settle();
      while (!env.source.idle()) env.wait_cycles(100);
      env.wait_cycles(300);
    endtask

    virtual task body();
      int unsigned fill_count;
      int unsigned delivered[int unsigned];
      longint unsigned counted;
      bit [31:0] value;
      reserved = NUM_CELLS / 64;
      capped_flow = flow_of(3, 0);
      lowered_flow = flow_of(4, 1);
      fill_count = NUM_CELLS * 7 / 10;
      env.source.rate = 0.0;
      bring_up();
      regs.set_flow_cap(capped_flow, 6);

      for (int unsigned round = 0; round < 2; round++) begin
        longint round_start;
        longint free_read;
        int unsigned free_cells;
        int unsigned held;
        int unsigned offered_before[int unsigned];
        int unsigned out_before[int unsigned];
        offered_before = offered;
        foreach (env.ports.delivered[i]) out_before[env.ports.delivered[i].slice]++;

        // Fill the buffer with the egress stalled
        configure(round);
        env.sink.ready_pct = 0;
        round_start = env.vif.cycle;
        offer(fill_count);
        settle();
        progress($sformatf("round %0d: %0d packets offered with the egress stalled", round,
                           fill_count));

        // Free list on the full buffer, from the setup cycle of the read
        begin
          gk_apb_txn t;
          t = env.apb.post(0, REG_FREE_CELLS, 0, 4'h0);
          wait (t.done);
          free_cells = t.rdata[15:0];
          free_read = t.cycle - 1 - t.wait_states;
        end

        // Lower a cap below the flow's occupancy and offer the flow more
        if (round == 0) begin
          regs.set_flow_cap(lowered_flow, 1);
          regs.write(REG_CAP_INDEX, capped_flow);
          regs.write(REG_CAP_CMD, 1);
          regs.poll(REG_CAP_CMD, 0, 0);
          regs.check(REG_CAP_VALUE, 6, "CAP_VALUE after a cap read");
          // The last two break tkeep after their decision beat, which a refusal outranks
          for (int i = 0; i < 4; i++) begin
            gk_packet p;
            p = make_packet(lowered_flow, 4, 3, i < 2 ? 150 : 700, next_id++);
            if (i >= 2) gk_corpus::apply_keep_fault(p, 1);
            p.may_drop = 1;
            offered[4]++;
            env.source.push(p);
          end
          settle();
        end

        // Release the egress and keep offering while the buffer drains
        env.sink.ready_pct = 100;
        env.source.rate = 1.0;
        offer(fill_count / 3);
        drain();
        env.source.rate = 0.0;

        // Cells held at the free-list read are those of every packet that entered before it
        held = cells_entered_between(round_start, free_read, env.ports.delivered);
        progress($sformatf("round %0d: FREE_CELLS %0d with %0d cells held", round, free_cells,
                           held));
        if (free_cells != NUM_CELLS - INGRESS_SPARE_CELLS - held)
          gk_log::error($sformatf("FREE_CELLS reads %0d on a stalled buffer holding %0d cells, expected %0d",
                                  free_cells, held, NUM_CELLS - INGRESS_SPARE_CELLS - held));

        // Every alpha must have both admitted and refused packets in the round
        foreach (env.ports.delivered[i]) delivered[env.ports.delivered[i].slice]++;
        for (int unsigned s = 0; s < 8; s++) begin
          int unsigned sent;
          int unsigned refused;
          sent = count_of(delivered, s) - count_of(out_before, s);
          refused = count_of(offered, s) - count_of(offered_before, s) - sent;
          progress($sformatf("round %0d slice %0d: %0d sent, %0d refused", round, s, sent,
                             refused));
          if (sent == 0 || (s < 7 && refused == 0))
            gk_log::error($sformatf("round %0d slice %0d: %0d sent and %0d refused, the threshold was not reached",
                                    round, s, sent, refused));
        end
        delivered.delete();
        regs.check(REG_FREE_CELLS, NUM_CELLS - INGRESS_SPARE_CELLS, "FREE_CELLS on an idle block");
      end

      // Refusals counted per slice, FLOW_CAP and BUFFER together, against the ports
      foreach (env.ports.delivered[i]) delivered[env.ports.delivered[i].slice]++;
      for (int unsigned s = 0; s < 8; s++) begin
        longint unsigned flow_cap;
        longint unsigned buffer;
        regs.read_counter(DROP_BASE + 16'(s * 'h80 + DROP_FLOW_CAP * 8), flow_cap);
        regs.read_counter(DROP_BASE + 16'(s * 'h80 + DROP_BUFFER * 8), buffer);
        progress($sformatf("slice %0d: FLOW_CAP %0d, BUFFER %0d, %0d offered, %0d sent", s,
                           flow_cap, buffer, count_of(offered, s), count_of(delivered, s)));
        if (flow_cap + buffer != count_of(offered, s) - count_of(delivered, s))
          gk_log::error($sformatf("slice %0d counts %0d refusals, %0d packets did not leave", s,
                                  flow_cap + buffer, count_of(offered, s) - count_of(delivered, s)));
        if ((s == 3 || s == 4) && flow_cap == 0)
          gk_log::error($sformatf("slice %0d: no FLOW_CAP drop on its capped flow", s));
      end
    endtask
  endclass

  // Interrupt bits outside the drop reasons, irq_o timing, CREDIT_OVERFLOWS, and the
  // COMMIT_BUSY window
  class gk_test_irq_credit extends gk_test;
    gk_apb_direct direct;
    gk_credit_probe probe;
    bit irq_at[longint];

    task record_irq();
      forever begin
        @(posedge env.vif.clk);
        if (env.vif.rst_n) irq_at[env.vif.cycle] = env.vif.irq;
      end
    endtask

    // irq_o must change to level in the given cycle and not before
    task expect_irq_edge(longint cycle, bit level, string what);
      while (env.vif.cycle <= cycle + 8) @(posedge env.vif.clk);
      if (!irq_at.exists(cycle - 1) || !irq_at.exists(cycle) || irq_at[cycle-1] != !level ||
          irq_at[cycle] != level) begin
        longint seen;
        seen = -1;
        for (longint k = cycle - 4; k <= cycle + 8 && seen < 0; k++)
          if (irq_at.exists(k) && irq_at[k] == level) seen = k;
        gk_log::error($sformatf("%s: irq_o expected %0d in cycle %0d and %0d in cycle %0d, read %0d and %0d, first %0d in cycle %0d",
                                what, !level, cycle - 1, level, cycle, irq_at[cycle-1],
                                irq_at[cycle], level, seen));
      end
    endtask

    task expect_bit(gk_apb_txn t, int unsigned index, bit level, string what);
      if (t.slverr || t.rdata[index] != level)
        gk_log::error($sformatf("%s: %04x bit %0d reads %0d (pslverr %0d), expected %0d", what,
                                t.addr, index, t.rdata[index], t.slverr, level));
    endtask

    task expect_refusal(gk_apb_txn t, bit refused, string what);
      if (t.slverr != refused)
        gk_log::error($sformatf("%s: pslverr %0d in access cycle %0d, expected %0d", what,
                                t.slverr, t.cycle, refused));
    endtask

    task init_done();
      gk_apb_txn t;
      progress("INIT_DONE bit and irq_o");
      regs.check(REG_INT_STATUS, 1 << INT_INIT_DONE, "INT_STATUS after the sweep");
      foreach (irq_at[c]) if (irq_at[c]) gk_log::error($sformatf("irq_o high in cycle %0d with INT_ENABLE clear", c));
      direct.edge_ending(env.vif.cycle + 2);
      direct.write(REG_INT_ENABLE, 1 << INT_INIT_DONE, t);
      expect_irq_edge(t.cycle + 2, 1, "INT_ENABLE set on a pending bit");
      direct.edge_ending(env.vif.cycle + 2);
      direct.write(REG_INT_STATUS, 1 << INT_INIT_DONE, t);
      expect_irq_edge(t.cycle + 2, 0, "INIT_DONE cleared");
      regs.check(REG_INT_STATUS, 0, "INT_STATUS after clearing INIT_DONE");
    endtask

    task credit_overflow();
      gk_apb_txn t;
      int unsigned overflows_before;
      longint first;
      progress("credit counter saturation");
      regs.write(REG_INT_ENABLE, 1 << INT_CREDIT_OVERFLOW);
      overflows_before = probe.overflows;
      @(negedge env.vif.clk);
      env.credit.pending += CREDIT_MAX - probe.counter + 3 * 255 + 17;
      while (env.credit.pending != 0) env.wait_cycles(1);
      env.wait_cycles(20);
      first = probe.first_overflow;
      progress($sformatf("%0d overflowing returns from cycle %0d", probe.overflows - overflows_before,
                         first));
      if (probe.overflows - overflows_before < 4) gk_log::error("the injected credit did not overflow");
      expect_irq_edge(first + 2, 1, "first overflowing return");
      regs.check(REG_CREDIT_OVERFLOWS, probe.overflows, "CREDIT_OVERFLOWS");

      // Read the bit in the setup cycle of the return and two cycles later
      direct.edge_ending(env.vif.cycle + 2);
      direct.write(REG_INT_STATUS, 1 << INT_CREDIT_OVERFLOW, t);
      expect_irq_edge(t.cycle + 2, 0, "CREDIT_OVERFLOW cleared");
      direct.edge_ending(env.vif.cycle + 2);
      @(negedge env.vif.clk);
      env.credit.pending += 1;
      @(posedge env.vif.clk);
      direct.read(REG_INT_STATUS, t);
      if (probe.last_overflow != t.cycle - 1)
        gk_log::error($sformatf("return seen in cycle %0d, wanted %0d", probe.last_overflow,
                                t.cycle - 1));
      expect_bit(t, INT_CREDIT_OVERFLOW, 0, "setup cycle of an overflowing return");
      direct.read(REG_INT_STATUS, t);
      expect_bit(t, INT_CREDIT_OVERFLOW, 1, "two cycles after an overflowing return");

      // Read it again with setup in the cycle after the return
      direct.edge_ending(env.vif.cycle + 2);
      direct.write(REG_INT_STATUS, 1 << INT_CREDIT_OVERFLOW, t);
      direct.edge_ending(env.vif.cycle + 2);
      @(negedge env.vif.clk);
      env.credit.pending += 1;
      @(posedge env.vif.clk);
      @(posedge env.vif.clk);
      direct.read(REG_INT_STATUS, t);
      if (probe.last_overflow != t.cycle - 2)
        gk_log::error($sformatf("return seen in cycle %0d, wanted %0d", probe.last_overflow,
                                t.cycle - 2));
      expect_bit(t, INT_CREDIT_OVERFLOW, 1, "cycle after an overflowing return");

      // An overflow in the access cycle of the clear leaves the bit set
      direct.edge_ending(env.vif.cycle + 2);
      direct.write(REG_INT_STATUS, 1 << INT_CREDIT_OVERFLOW, t, 4'hf, 1);
      if (probe.last_overflow != t.cycle)
        gk_log::error($sformatf("return seen in cycle %0d, the clear in cycle %0d",
                                probe.last_overflow, t.cycle));
      env.wait_cycles(3);
      regs.read(REG_INT_STATUS, t.rdata);
      if (!t.rdata[INT_CREDIT_OVERFLOW])
        gk_log::error("CREDIT_OVERFLOW cleared in the cycle of an overflow");
      if (!env.vif.irq) gk_log::error("irq_o low with CREDIT_OVERFLOW set and enabled");
      direct.edge_ending(env.vif.cycle + 2);
      direct.write(REG_INT_STATUS, 1 << INT_CREDIT_OVERFLOW, t);
      expect_irq_edge(t.cycle + 2, 0, "CREDIT_OVERFLOW cleared with no return");
      regs.check(REG_INT_STATUS, 0, "INT_STATUS after the last clear");
      regs.check(REG_CREDIT_OVERFLOWS, probe.overflows, "CREDIT_OVERFLOWS");
    endtask

    // COMMIT and reads of STATUS or INT_STATUS at chosen setup cycles after it
    task commit_then(bit [15:0] addr[], int unsigned gap[], output gk_apb_txn t[$],
                     output longint c);
      gk_apb_txn w;
      gk_apb_txn got[$];
      longint last;
      direct.edge_ending(env.vif.cycle + 2);
      direct.write(REG_COMMIT, 1, w);
      expect_refusal(w, 0, "COMMIT with the block idle");
      c = w.cycle + 1;
      last = w.cycle;
      foreach (addr[i]) begin
        gk_apb_txn r;
        // the setup cycle of a transfer is the cycle after the edge it starts from, which is the
        // access edge of the one before when they are chained
        if (last != c + gap[i] - 1) direct.edge_ending(c + gap[i] - 1);
        if (addr[i] == REG_COMMIT) direct.write(REG_COMMIT, 1, r);
        else direct.read(addr[i], r);
        if (r.cycle - 1 - r.wait_states != c + gap[i])
          gk_log::error($sformatf("setup of %04x in cycle %0d, wanted %0d", addr[i],
                                  r.cycle - 1 - r.wait_states, c + gap[i]));
        last = r.cycle;
        got.push_back(r);
      end
      t = got;
    endtask

    task commit_window();
      gk_apb_txn t[$];
      longint c;
      progress("COMMIT_BUSY, COMMIT_DONE and refused commits");
      regs.write(REG_INT_ENABLE, 1 << INT_COMMIT_DONE);

      commit_then('{REG_STATUS, REG_STATUS, REG_STATUS, REG_INT_STATUS}, '{0, 2, 4, 6}, t, c);
      expect_bit(t[0], STATUS_COMMIT_BUSY, 1, "STATUS read with setup c");
      expect_bit(t[1], STATUS_COMMIT_BUSY, 1, "STATUS read with setup c + 2");
      expect_bit(t[2], STATUS_COMMIT_BUSY, 0, "STATUS read with setup c + 4");
      expect_bit(t[3], INT_COMMIT_DONE, 1, "INT_STATUS read with setup c + 6");
      expect_irq_edge(c + 6, 1, "COMMIT_DONE set at the end of c + 4");
      regs.write(REG_INT_STATUS, 1 << INT_COMMIT_DONE);

      commit_then('{REG_STATUS, REG_STATUS, REG_INT_STATUS}, '{1, 3, 5}, t, c);
      expect_bit(t[0], STATUS_COMMIT_BUSY, 1, "STATUS read with setup c + 1");
      expect_bit(t[1], STATUS_COMMIT_BUSY, 1, "STATUS read with setup c + 3");
      expect_bit(t[2], INT_COMMIT_DONE, 1, "INT_STATUS read with setup c + 5");
      regs.write(REG_INT_STATUS, 1 << INT_COMMIT_DONE);

      commit_then('{REG_INT_STATUS}, '{4}, t, c);
      expect_bit(t[0], INT_COMMIT_DONE, 0, "INT_STATUS read with setup c + 4");
      env.wait_cycles(10);
      regs.write(REG_INT_STATUS, 1 << INT_COMMIT_DONE);

      // A COMMIT whose setup falls in c to c + 3 is refused, one in c + 4 takes effect in c + 6
      commit_then('{REG_COMMIT, REG_COMMIT, REG_COMMIT}, '{0, 2, 4}, t, c);
      expect_refusal(t[0], 1, "COMMIT with setup c");
      expect_refusal(t[1], 1, "COMMIT with setup c + 2");
      expect_refusal(t[2], 0, "COMMIT with setup c + 4");
      env.wait_cycles(10);
      commit_then('{REG_COMMIT, REG_COMMIT}, '{1, 3}, t, c);
      expect_refusal(t[0], 1, "COMMIT with setup c + 1");
      expect_refusal(t[1], 1, "COMMIT with setup c + 3");
      env.wait_cycles(10);
      regs.write(REG_INT_STATUS, 1 << INT_COMMIT_DONE);
      regs.write(REG_INT_ENABLE, 0);
    endtask

    virtual task body();
      gk_traffic traffic;
      int unsigned overflows;
      probe = new();
      env.add_observer(probe);
      direct = new(env);
      expect_all_delivered = 1;
      bring_up();
      fork
        record_irq();
      join_none
      init_done();
      credit_overflow();
      commit_window();

      // Traffic on a saturated counter, which must not overflow again
      progress("traffic on the saturated credit counter");
      overflows = probe.overflows;
      traffic = new();
      traffic.len_min = 64;
      traffic.len_max = 3000;
      traffic.num_flows = NUM_FLOWS < 64 ? NUM_FLOWS : 64;
      env.source.rate = 0.5;
      for (int i = 0; i < 300; i++) env.source.push(traffic.next());
      drain();
      regs.check(REG_CREDIT_OVERFLOWS, overflows, "CREDIT_OVERFLOWS after traffic");
    endtask
  endclass

  // Address map, refusals with strobe merges, wait states and the CAP_BUSY window
  class gk_test_reg_access extends gk_test;
    gk_apb_direct direct;
    bit [15:0] mapped[$];
    bit [15:0] holes[$];

    function void map_addresses();
      bit [15:0] globals[] = '{16'h0000, 16'h0004, 16'h0008, 16'h000C, 16'h0010, 16'h0018,
                               16'h001C, 16'h0020, 16'h0024, 16'h0028, 16'h002C, 16'h0044,
                               16'h0048, 16'h004C, 16'h0060, 16'h0064};
      foreach (globals[i]) mapped.push_back(globals[i]);
      for (bit [15:0] a = 16'h0030; a <= 16'h0040; a += 4) holes.push_back(a);
      for (bit [15:0] a = 16'h0050; a < 16'h0060; a += 4) holes.push_back(a);
      for (bit [15:0] a = 16'h006C; a < 16'h0100; a += 4) holes.push_back(a);
      holes.push_back(16'h0FFC);
      for (int unsigned s = 0; s < 64; s += (s < 2 || s >= NUM_SLICES - 1) ? 1 : NUM_SLICES / 4)
        for (bit [15:0] o = 0; o < 16'h80; o += 4) begin
          bit [15:0] a;
          a = SLICE_BASE + 16'(s) * SLICE_STRIDE + o;
          if (s < NUM_SLICES && (o < 16'h38 || (o >= 16'h40 && o < 16'h58))) mapped.push_back(a);
          else holes.push_back(a);
        end
      for (int unsigned s = 0; s < 64; s += (s < 1 || s >= NUM_SLICES - 1) ? 1 : NUM_SLICES / 2)
        for (bit [15:0] o = 0; o < 16'h10; o += 4) begin
          if (s < NUM_SLICES) mapped.push_back(TX_BASE + 16'(s) * 16'h10 + o);
          else holes.push_back(TX_BASE + 16'(s) * 16'h10 + o);
        end
      mapped.push_back(TUSER_DROPS);
      mapped.push_back(TUSER_DROPS + 4);
      for (bit [15:0] a = TUSER_DROPS + 8; a < TUSER_DROPS + 16'h20; a += 4) holes.push_back(a);
      for (int unsigned s = 0; s < 64; s += (s < 1 || s >= NUM_SLICES - 1) ? 1 : NUM_SLICES / 2)
        for (int unsigned r = 0; r < 16; r++) for (int unsigned w = 0; w < 2; w++) begin
          bit [15:0] a;
          a = DROP_BASE + 16'(s * 'h80 + r * 8 + w * 4);
          if (s < NUM_SLICES && r >= 1 && r <= 10 && r != 6) mapped.push_back(a);
          else holes.push_back(a);
        end
      holes.push_back(16'h6000);
      holes.push_back(16'hFFFC);
    endfunction

    // Values near the range limits, with random ones between
    function bit [31:0] edge_value();
      bit [31:0] values[] = '{0, 1, 3, 4, 7, NUM_CELLS, NUM_CELLS + 1, NUM_FLOWS - 1, NUM_FLOWS,
                              9215, 9216, 32'h100, 32'h40, 32'hFFFF, 32'h1_0000, 32'hFFFF_FFFF,
                              COMMIT_RATE_MIN - 1, COMMIT_RATE_MIN, COMMIT_RATE_MAX,
                              COMMIT_RATE_MAX + 1, COMMIT_INV_MAX, COMMIT_INV_MAX + 1,
                              INV_WEIGHT_MIN - 1, INV_WEIGHT_MIN, INV_WEIGHT_MAX,
                              INV_WEIGHT_MAX + 1, INV_WEIGHT_RESET};
      if ($urandom_range(3) == 0) return $urandom;
      return values[$urandom_range(values.size() - 1)];
    endfunction

    task strobe_merges();
      bit [15:0] inv;
      bit [15:0] reserve;
      gk_apb_txn t;
      progress("refusals after the strobe merge");
      inv = regs.slice_addr(1, S_INV_WEIGHT);
      reserve = regs.slice_addr(2, S_RESERVED_CELLS);
      regs.write(inv, 32'h0480);
      t = env.apb.post(1, inv, 32'h0000_0000, 4'b0010);
      wait (t.done);
      if (!t.slverr) gk_log::error("INV_WEIGHT merged to 128 through strobe 0010 was taken");
      t = env.apb.post(1, inv, 32'h0000_0000, 4'b0000);
      wait (t.done);
      if (t.slverr) gk_log::error("write with no strobe refused");
      regs.write(inv, 32'h0040_0000, 1);
      regs.check(inv, 32'h0480, "INV_WEIGHT after refused and empty writes");
      t = env.apb.post(1, reserve, 32'h0000_FF00, 4'b0010);
      wait (t.done);
      if (!t.slverr) gk_log::error("RESERVED_CELLS merged above NUM_CELLS was taken");
      regs.write(reserve, NUM_CELLS);
      regs.write(regs.slice_addr(2, S_HELD_CAP), NUM_CELLS + 1, 1);
      regs.write(regs.slice_addr(3, S_ALPHA_SHIFT), 32'hC, 1);
      regs.write(regs.slice_addr(3, S_ALPHA_SHIFT), 32'hB);
      regs.check(regs.slice_addr(3, S_ALPHA_SHIFT), 3, "ALPHA_SHIFT written as 0xB");
      regs.write(REG_TICK_FACTOR, 32'h100, 1);
      regs.write(REG_TIMEOUT_TICKS, 32'h40, 1);
      regs.write(REG_TIMEOUT_TICKS, 32'h7F);
      regs.check(REG_TIMEOUT_TICKS, 63, "TIMEOUT_TICKS written as 0x7F");
      t = env.apb.post(1, REG_FLOW_QUANTUM, 32'h0000_2300, 4'b0010);
      wait (t.done);
      if (!t.slverr) gk_log::error("FLOW_QUANTUM merged to 8,960 was taken");
      regs.write(regs.slice_addr(0, S_CLASS_QUANTUM + 4 * 5), 9215, 1);
      regs.write(REG_CAP_VALUE, NUM_CELLS + 1, 1);
      regs.write(REG_CAP_CMD, 3, 1);
      regs.write(REG_COMMIT, 0);
      t = env.apb.post(1, REG_COMMIT, 1, 4'b0000);
      wait (t.done);
      if (t.slverr) gk_log::error("COMMIT with no strobe refused");
      regs.write(regs.slice_addr(0, S_PEAK_RATE), 32'hFFFF_FFFF);
      regs.check(regs.slice_addr(0, S_PEAK_RATE), 32'h80FF_FFFF, "PEAK_RATE written as all ones");
      regs.write(regs.slice_addr(0, S_PEAK_RATE), 32'h8000_0000);
    endtask

    // A nonzero COMMIT_RATE outside the lowest committed rate and the line rate is refused and
    // the value kept
    task commit_rate_floor();
      bit [15:0] rate;
      bit [15:0] inv;
      gk_apb_txn t;
      int unsigned refused[] = '{1, 64, 127};
      progress($sformatf("COMMIT_RATE range %0d to %0d", COMMIT_RATE_MIN, COMMIT_RATE_MAX));
      rate = regs.slice_addr(1, S_COMMIT_RATE);
      inv = regs.slice_addr(1, S_COMMIT_INV_RATE);

      // Lowest rate and zero are taken, lower nonzero rates refused
      regs.write(rate, COMMIT_RATE_MIN);
      regs.check(rate, COMMIT_RATE_MIN, "COMMIT_RATE written as the lowest rate");
      foreach (refused[i]) regs.write(rate, refused[i], 1);
      regs.check(rate, COMMIT_RATE_MIN, "COMMIT_RATE after refused writes below the floor");
      regs.write(rate, 0);
      regs.check(rate, 0, "COMMIT_RATE written as 0");
      regs.write(rate, COMMIT_RATE_MIN - 1, 1);
      regs.check(rate, 0, "COMMIT_RATE after a refused write from 0");
      regs.write(rate, COMMIT_RATE_MIN + 1);
      regs.check(rate, COMMIT_RATE_MIN + 1, "COMMIT_RATE written just above the floor");

      // Line rate is taken, higher rates refused
      regs.write(rate, COMMIT_RATE_MAX);
      regs.check(rate, COMMIT_RATE_MAX, "COMMIT_RATE written as the line rate");
      regs.write(rate, COMMIT_RATE_MAX + 1, 1);
      regs.write(rate, 32'hFF_FFFF, 1);
      regs.check(rate, COMMIT_RATE_MAX, "COMMIT_RATE after refused writes above the line rate");

      // The floor applies to the value after the strobe merge
      regs.write(rate, 32'h0001_007F);
      t = env.apb.post(1, rate, 32'h0000_0000, 4'b0100);
      wait (t.done);
      if (!t.slverr) gk_log::error("COMMIT_RATE merged to 127 through strobe 0100 was taken");
      regs.check(rate, 32'h0001_007F, "COMMIT_RATE after a refused merge");
      t = env.apb.post(1, rate, 32'h0000_0080, 4'b0001);
      wait (t.done);
      if (t.slverr) gk_log::error("COMMIT_RATE merged to 65,664 through strobe 0001 was refused");

      // COMMIT_INV_RATE holds 24 bits and refuses an inverse above that of the lowest rate
      regs.write(inv, COMMIT_INV_MAX);
      regs.check(inv, COMMIT_INV_MAX, "COMMIT_INV_RATE written as the inverse of the lowest rate");
      regs.write(inv, COMMIT_INV_MAX + 1, 1);
      regs.write(inv, 32'hFFFF_FFFF, 1);
      regs.check(inv, COMMIT_INV_MAX, "COMMIT_INV_RATE after refused writes above the limit");
      t = env.apb.post(1, inv, 32'h0000_0001, 4'b0001);
      wait (t.done);
      if (!t.slverr) gk_log::error("COMMIT_INV_RATE merged above the limit was taken");
      regs.write(inv, 32'hFF00_0010);
      regs.check(inv, 16, "COMMIT_INV_RATE written with bits above 23 set");
      regs.write(inv, 0);
      regs.write(rate, 0);
    endtask

    // INV_WEIGHT holds 22 bits and refuses a value below 1,024 (a weight above 4,096), and the
    // former LINK_INV address is unmapped
    task weight_floor();
      bit [15:0] inv;
      bit [31:0] data;
      gk_apb_txn t;
      int unsigned refused[] = '{0, 1, 512, INV_WEIGHT_MIN - 1};
      progress($sformatf("INV_WEIGHT range %0d to %0d", INV_WEIGHT_MIN, INV_WEIGHT_MAX));
      inv = regs.slice_addr(2, S_INV_WEIGHT);
      regs.check(inv, INV_WEIGHT_RESET, "INV_WEIGHT reset value");

      // Weight 4,096 and weight 1 are taken, larger weights refused with the value kept
      regs.write(inv, INV_WEIGHT_MIN);
      regs.check(inv, INV_WEIGHT_MIN, "INV_WEIGHT written as weight 4,096");
      foreach (refused[i]) regs.write(inv, refused[i], 1);
      regs.check(inv, INV_WEIGHT_MIN, "INV_WEIGHT after refused writes below 1,024");
      regs.write(inv, INV_WEIGHT_MAX);
      regs.check(inv, INV_WEIGHT_MAX, "INV_WEIGHT written as 2^22 - 1");
      regs.write(inv, inv_for_weight(4095));
      regs.check(inv, 1024, "INV_WEIGHT for weight 4,095");
      regs.write(inv, inv_for_weight(3));
      regs.check(inv, 1398101, "INV_WEIGHT for weight 3");

      // Bits above 21 are not stored, so 2^22 writes a field of 0 and is refused
      regs.write(inv, 32'hFFC0_0400);
      regs.check(inv, 32'h0400, "INV_WEIGHT written with bits above 21 set");
      regs.write(inv, 32'h0040_0000, 1);
      regs.write(inv, 32'h0080_03FF, 1);
      regs.check(inv, 32'h0400, "INV_WEIGHT after writes whose field is below 1,024");

      // The floor applies to the value after the strobe merge
      regs.write(inv, 32'h0001_0000);
      t = env.apb.post(1, inv, 32'h0000_0000, 4'b0100);
      wait (t.done);
      if (!t.slverr) gk_log::error("INV_WEIGHT merged to 0 through strobe 0100 was taken");
      t = env.apb.post(1, inv, 32'h0000_03FF, 4'b0011);
      wait (t.done);
      if (t.slverr) gk_log::error("INV_WEIGHT merged to 66,559 through strobe 0011 was refused");
      regs.check(inv, 32'h0001_03FF, "INV_WEIGHT after strobed writes");
      t = env.apb.post(1, inv, 32'h0000_0000, 4'b0100);
      wait (t.done);
      if (!t.slverr) gk_log::error("INV_WEIGHT merged to 1,023 through strobe 0100 was taken");
      t = env.apb.post(1, inv, 32'h0000_0400, 4'b0010);
      wait (t.done);
      if (t.slverr) gk_log::error("INV_WEIGHT merged to 66,815 through strobe 0010 was refused");
      regs.write(inv, INV_WEIGHT_RESET);

      // The former LINK_INV address
      regs.read(16'h0040, data, 1);
      regs.write(16'h0040, 4, 1);
      regs.write(16'h0040, 0, 1);
    endtask

    task wait_states();
      bit [15:0] addr[] = '{REG_SCRATCH, TX_BASE, TX_BASE + 4, DROP_BASE + 16'(DROP_BUFFER * 8),
                            DROP_BASE + 16'(DROP_BUFFER * 8 + 4), REG_FREE_CELLS};
      int unsigned want[] = '{0, 4, 0, 4, 0, 0};
      progress("wait states on an idle block");
      foreach (addr[i]) begin
        gk_apb_txn t;
        t = env.apb.post(0, addr[i], 0, 4'h0);
        wait (t.done);
        if (t.wait_states != want[i])
          gk_log::error($sformatf("read of %04x took %0d wait states, expected %0d", addr[i],
                                  t.wait_states, want[i]));
      end
    endtask

    // Cap registers are refused while BUSY, which clears three cycles after the cap access
    task cap_window();
      gk_apb_txn cmd;
      gk_apb_txn t;
      int unsigned flow;
      progress("CAP_BUSY window");
      flow = NUM_FLOWS - 3;
      regs.write(REG_CAP_INDEX, flow);
      regs.write(REG_CAP_VALUE, 7);
      direct.edge_ending(env.vif.cycle + 2);
      direct.write(REG_CAP_CMD, 2, cmd);
      direct.read(REG_CAP_CMD, t);
      if (!t.rdata[0]) gk_log::error("CAP_CMD BUSY clear with setup a + 1");
      direct.write(REG_CAP_INDEX, 5, t);
      if (!t.slverr) gk_log::error("CAP_INDEX write with setup a + 3 taken while BUSY");
      direct.edge_ending(cmd.cycle + 4);
      direct.write(REG_CAP_VALUE, 9, t);
      if (t.slverr) gk_log::error("CAP_VALUE write with setup a + 5 refused");
      regs.check(REG_CAP_INDEX, flow, "CAP_INDEX after a refused write");
      regs.write(REG_CAP_CMD, 1);
      regs.poll(REG_CAP_CMD, 0, 0);
      regs.check(REG_CAP_VALUE, 7, "cap read back");
      direct.edge_ending(env.vif.cycle + 2);
      direct.write(REG_CAP_CMD, 1, cmd);
      direct.write(REG_CAP_VALUE, 2, t);
      if (!t.slverr) gk_log::error("CAP_VALUE write with setup a + 1 taken while BUSY");
      regs.poll(REG_CAP_CMD, 0, 0);
      regs.check(REG_CAP_VALUE, 7, "CAP_VALUE after a read command");
      regs.write(REG_CAP_VALUE, NUM_CELLS);
      regs.write(REG_CAP_CMD, 2);
      regs.poll(REG_CAP_CMD, 0, 0);
    endtask

    // CAP_BUSY at setups a + 1 to a + 5, one cap read command per probe
    task cap_busy_setups();
      int unsigned flow;
      int unsigned busy_reads;
      int unsigned refusals;
      progress("CAP_BUSY at setups a + 1 to a + 5");
      flow = NUM_FLOWS / 2 + 1;
      busy_reads = 0;
      refusals = 0;
      regs.write(REG_CAP_INDEX, flow);
      regs.write(REG_CAP_VALUE, 11);
      regs.write(REG_CAP_CMD, 2);
      regs.poll(REG_CAP_CMD, 0, 0);
      for (int unsigned k = 1; k <= 5; k++) begin
        for (int unsigned probe = 0; probe < 3; probe++) begin
          gk_apb_txn cmd;
          gk_apb_txn t;
          bit busy;
          bit want;
          want = (k <= 3);

          // Read the cap, then probe in setup cycle a + k
          direct.edge_ending(env.vif.cycle + 2);
          direct.write(REG_CAP_CMD, 1, cmd);
          if (cmd.slverr) gk_log::error("cap read command refused with CAP_BUSY clear");
          if (k > 1) direct.edge_ending(cmd.cycle + k - 1);
          case (probe)
            0: begin
              direct.read(REG_STATUS, t);
              busy = t.rdata[STATUS_CAP_BUSY];
            end
            1: begin
              direct.read(REG_CAP_CMD, t);
              busy = t.rdata[0];
            end
            default: begin
              direct.write(REG_CAP_VALUE, 11, t);
              busy = t.slverr;
            end
          endcase
          if (t.cycle - t.wait_states - 1 != cmd.cycle + k)
            gk_log::error($sformatf("CAP_BUSY probe has setup %0d, wanted a + %0d = %0d",
                                    t.cycle - t.wait_states - 1, k, cmd.cycle + k));
          if (busy != want)
            gk_log::error($sformatf("%s with setup a + %0d: CAP_BUSY %0d, expected %0d",
                                    probe == 0 ? "STATUS read" : probe == 1 ? "CAP_CMD read" :
                                    "CAP_VALUE write", k, busy, want));
          if (probe < 2) busy_reads += busy;
          else refusals += busy;
          regs.poll(REG_CAP_CMD, 0, 0);
          regs.check(REG_CAP_VALUE, 11, "cap read back after a probe");
        end
      end
      progress($sformatf("CAP_BUSY read set in %0d of 10 reads and %0d of 5 writes refused (expected 6 and 3)",
                         busy_reads, refusals));
      regs.write(REG_CAP_VALUE, NUM_CELLS);
      regs.write(REG_CAP_CMD, 2);
      regs.poll(REG_CAP_CMD, 0, 0);
    endtask

    virtual task body();
      bit [15:0] every[$];
      direct = new(env);
      bring_up();
      map_addresses();
      progress($sformatf("%0d mapped words and %0d holes", mapped.size(), holes.size()));

      // Read and write the holes, read every mapped word
      foreach (holes[i]) begin
        bit [31:0] data;
        regs.read(holes[i], data, 1);
        begin
          gk_apb_txn t;
          t = env.apb.post(1, holes[i], $urandom, 4'($urandom));
          wait (t.done);
          if (!t.slverr) gk_log::error($sformatf("write to unmapped %04x taken", holes[i]));
        end
      end
      foreach (mapped[i]) begin
        bit [31:0] data;
        regs.read(mapped[i], data);
      end
      progress("holes and mapped words read");
      strobe_merges();
      commit_rate_floor();
      weight_floor();
      wait_states();
      cap_window();
      cap_busy_setups();

      // Random writes and reads with strobes, each checked by the register model
      every = mapped;
      foreach (holes[i]) if (i % 8 == 0) every.push_back(holes[i]);
      for (int i = 0; i < 1500; i++) begin
        gk_apb_txn t;
        bit [15:0] a;
        a = every[$urandom_range(every.size() - 1)];
        if ($urandom_range(1)) t = env.apb.post(1, a, edge_value(), 4'($urandom));
        else t = env.apb.post(0, a, 0, 4'h0);
        if (i % 500 == 499) begin
          wait (t.done);
          progress($sformatf("%0d random accesses", i + 1));
        end
      end
      while (env.apb.queue.size() != 0) env.wait_cycles(10);
      env.wait_cycles(10);
      progress($sformatf("%0d APB accesses in all", env.apb.completed));
    endtask
  endclass

  // Limited peak rates on backlogged slices against a flood. A slice can start no more than its
  // bucket allows in any window: the depth, the refills over the window and the lead of the
  // decisions ahead of the link, one overdrawn packet and one more for the decision in progress.
  class gk_test_peak_bound extends gk_uc_test;
    localparam longint WINDOW = 65536;
    // Link time of 143 cells decided ahead of a first beat, rounded up
    localparam longint LEAD_CYCLES = 2000;

    virtual task body();
      int unsigned limited[] = '{1, 2, 3};
      real gbps[] = '{2.0, 5.0, 5.0};
      int unsigned depth[] = '{0, 0, 100000};
      longint access;
      longint from;
      int unsigned checked;
      max_cycles = 800000;
      expect_all_delivered = 0;
      env.source.rate = 1.2;
      start_test();

      // Limit three slices, flood them and five others
      foreach (limited[i]) begin
        regs.slice_write(limited[i], S_PEAK_RATE, rate_field(gbps[i]));
        regs.slice_write(limited[i], S_PEAK_DEPTH, depth[i]);
      end
      regs.commit_write(access);
      regs.poll(REG_STATUS, STATUS_COMMIT_BUSY, 0);
      from = access + 2 * longint'(NUM_SLICES) + 10 + LEAD_CYCLES;
      progress("peak rates of 2, 5 and 5 Gb/s on slices 1 to 3, all eight slices backlogged");
      // Offer each limited slice 1.3 times its peak rate, so that its backlog drains quickly
      mix.clear();
      foreach (limited[i]) mix.add(limited[i], 1.3 * gbps[i] / 120.0, 78, 1518);
      for (int unsigned s = 0; s < 8; s++)
        if (s < 1 || s > 3) mix.add(s, (1.0 - 1.3 * 12.0 / 120.0) / 5.0, 64, 3000);
      feed_until(env.vif.cycle + 220000);
      wait_source_idle();
      env.drain(20000);

      // Slide a window over the first beats of each limited slice
      checked = 0;
      foreach (limited[i]) begin
        longint starts[$];
        int unsigned lengths[$];
        real rate;
        real bound;
        real most;
        longint total;
        int unsigned over;
        int unsigned low;
        longint sum;
        rate = real'(rate_field(gbps[i])) / 32768.0;
        bound = rate * real'(WINDOW + LEAD_CYCLES) + 2.0 * real'(MAX_PKT_BYTES);
        if (depth[i] > rate_field(gbps[i]) / 4096 + MAX_PKT_BYTES) bound += real'(depth[i]);
        else bound += real'(rate_field(gbps[i]) / 4096 + MAX_PKT_BYTES);
        foreach (probe.sent[k])
          if (probe.sent[k].slice == limited[i] && probe.sent[k].first_cycle >= from) begin
            starts.push_back(probe.sent[k].first_cycle);
            lengths.push_back(probe.sent[k].length);
          end
        most = 0.0;
        total = 0;
        over = 0;
        low = 0;
        sum = 0;
        foreach (starts[k]) begin
          total += lengths[k];
          sum += lengths[k];
          while (starts[k] - starts[low] >= WINDOW) begin
            sum -= lengths[low];
            low++;
          end
          if (starts[k] - starts[0] >= WINDOW) begin
            checked++;
            if (real'(sum) > most) most = real'(sum);
            if (real'(sum) > bound) over++;
          end
        end
        figure($sformatf("slice %0d at %0.1f Gb/s, depth %0d: at most %0.0f bytes started in a %0d-cycle window against a bound of %0.0f, %0d windows over, %0.2f Gb/s on average",
                         limited[i], gbps[i], depth[i], most, WINDOW, bound, over,
                         starts.size() < 2 ? 0.0 : real'(total) * 8.0 * 0.4 /
                         real'(starts[$] - starts[0] + 1)));
        if (over != 0)
          gk_log::error($sformatf("slice %0d started more than its peak bucket allows in %0d windows",
                                  limited[i], over));
        if (starts.size() < 2 || starts[$] - starts[0] < 2 * WINDOW)
          gk_log::error($sformatf("slice %0d sent too little to check a window", limited[i]));
      end
      progress($sformatf("%0d windows checked", checked));
    endtask
  endclass

  // STATUS.INIT_DONE, its interrupt bit and the first rise of s_axis_tready_o after each reset,
  // and FREE_CELLS across the end of the free-list sweep
  class gk_test_init_status extends gk_test;
    int unsigned free_reads;
    int unsigned free_misses;
    string free_seen;

    // FREE_CELLS of a block that holds no packet, by the setup cycle of the read. It reads
    // NUM_CELLS up to cycle NUM_CELLS + 1, then one less a cycle down to NUM_CELLS - 16 in cycle
    // NUM_CELLS + 17, as the ingress fills its cache.
    function int unsigned idle_free_cells(longint setup);
      longint taken;
      taken = setup - (NUM_CELLS + 1);
      if (taken < 0) taken = 0;
      if (taken > INGRESS_SPARE_CELLS) taken = INGRESS_SPARE_CELLS;
      return NUM_CELLS - int'(taken);
    endfunction

    task read_free_cells(gk_apb_direct direct);
      gk_apb_txn t;
      longint setup;
      direct.read(REG_FREE_CELLS, t);
      setup = t.cycle - 1 - t.wait_states;
      free_seen = {free_seen, $sformatf(" %0d:%0d", setup, t.rdata[15:0])};
      free_reads++;
      if (t.slverr || t.rdata[15:0] != idle_free_cells(setup)) begin
        free_misses++;
        gk_log::error($sformatf("FREE_CELLS reads %0d with setup cycle %0d, expected %0d",
                                t.rdata[15:0], setup, idle_free_cells(setup)));
      end
    endtask

    virtual task body();
      bit [15:0] addr[4] = '{REG_STATUS, REG_STATUS, REG_INT_STATUS, REG_INT_STATUS};
      int unsigned index[4] = '{STATUS_INIT_DONE, STATUS_INIT_DONE, INT_INIT_DONE, INT_INIT_DONE};
      longint setup[4] = '{NUM_FLOWS, NUM_FLOWS + 1, NUM_FLOWS, NUM_FLOWS + 1};
      bit level[4] = '{0, 1, 0, 1};
      longint ready_want;
      gk_apb_direct direct;
      direct = new(env);

      // The free list ends its sweep with the flow sweep where the two sizes match, and the
      // ingress then fills its cache of free cells first
      ready_want = NUM_CELLS < NUM_FLOWS ? NUM_FLOWS + 2 : NUM_FLOWS + 6;
      foreach (addr[r]) begin
        gk_apb_txn t;
        longint ready_at;
        env.reset();
        ready_at = -1;
        fork
          begin
            while (ready_at < 0) begin
              @(posedge env.vif.clk);
              if (env.vif.s_tready === 1'b1) ready_at = env.vif.cycle;
            end
          end
        join_none
        direct.edge_ending(setup[r] - 1);
        direct.read(addr[r], t);
        progress($sformatf("reset %0d: %04x with setup cycle %0d reads %08x", r, addr[r],
                           t.cycle - 1 - t.wait_states, t.rdata));
        if (t.cycle - 1 - t.wait_states != setup[r])
          gk_log::error($sformatf("read set up in cycle %0d, wanted %0d",
                                  t.cycle - 1 - t.wait_states, setup[r]));
        if (t.slverr || t.rdata[index[r]] != level[r])
          gk_log::error($sformatf("%04x bit %0d reads %0d with setup cycle %0d, expected %0d",
                                  addr[r], index[r], t.rdata[index[r]], setup[r], level[r]));
        while (ready_at < 0 && env.vif.cycle < ready_want + 100) env.wait_cycles(1);
        if (ready_at != ready_want)
          gk_log::error($sformatf("s_axis_tready_o first high in cycle %0d, expected %0d", ready_at,
                                  ready_want));
      end

      // Read FREE_CELLS in every setup cycle around the end of the free-list sweep. Back-to-back
      // reads set up every other cycle, so two resets cover the odd and the even cycles.
      for (int phase = 0; phase < 2; phase++) begin
        env.reset();
        free_seen = "";

        // Read at the start and in the middle of the sweep
        direct.edge_ending(phase);
        read_free_cells(direct);
        direct.edge_ending(NUM_CELLS / 2 + phase);
        read_free_cells(direct);

        // Read back to back across the end of the sweep and the cache fill
        direct.edge_ending(NUM_CELLS - 4 + phase);
        while (env.vif.cycle < NUM_CELLS + 20) read_free_cells(direct);

        // Read once after INIT_DONE
        direct.edge_ending(NUM_FLOWS + 40 + phase);
        read_free_cells(direct);
        progress($sformatf("FREE_CELLS by setup cycle after reset %0d:%s", 4 + phase, free_seen));
      end
      progress($sformatf("FREE_CELLS: %0d reads, %0d off the rule", free_reads, free_misses));

      // Traffic after the last reset
      begin
        gk_traffic traffic;
        expect_all_delivered = 1;
        traffic = new();
        traffic.len_min = 64;
        traffic.len_max = 2000;
        for (int i = 0; i < 100; i++) env.source.push(traffic.next());
        drain();
      end
    endtask
  endclass

  // Cap writes that land in a stream of requests on the same flow. The cap is lowered below the
  // flow's occupancy, so the request in the cycle the new cap takes effect decides the count.
  class gk_test_cap_timing extends gk_test;
    virtual task body();
      int unsigned next_id = 3000000;
      int unsigned trials = 9;
      int unsigned offered[int unsigned];
      int unsigned sent[int unsigned];
      env.source.rate = 0.0;
      bring_up();
      env.sink.ready_pct = 0;

      // Lower each flow's cap a few cycles apart from the last trial, so the write meets the
      // requests at every phase of their three-cycle spacing
      for (int unsigned trial = 0; trial < trials; trial++) begin
        int unsigned flow;
        int unsigned seen;
        flow = 500 + trial;
        seen = env.in_monitor.packets;
        for (int i = 0; i < 40; i++) begin
          gk_packet p;
          p = make_packet(flow, trial % NUM_SLICES, 2, 150, next_id++);
          p.may_drop = 1;
          env.source.push(p);
        end
        offered[flow] = 40;
        while (env.in_monitor.packets < seen + 12) env.wait_cycles(1);
        env.wait_cycles(trial % 3);
        regs.set_flow_cap(flow, 6);
        while (!env.source.idle()) env.wait_cycles(10);
        env.wait_cycles(100);
      end
      progress($sformatf("%0d flows capped in mid-stream with the egress stalled", trials));

      env.sink.ready_pct = 100;
      drain();
      foreach (env.ports.delivered[i]) sent[env.ports.delivered[i].flow]++;
      foreach (offered[flow]) begin
        progress($sformatf("flow %0d: %0d of %0d packets sent", flow,
                           sent.exists(flow) ? sent[flow] : 0, offered[flow]));
        if (!sent.exists(flow) || sent[flow] == offered[flow] || sent[flow] <= 6)
          gk_log::error($sformatf("flow %0d: the cap write did not fall inside the stream", flow));
      end

      // Restore the caps
      foreach (offered[flow]) regs.set_flow_cap(flow, NUM_CELLS);
    endtask
  endclass

  // Arrival tests by name
  function automatic gk_test arrival_test(string name);
    case (name)
      "admit_alpha": begin gk_test_admit_alpha t = new(); return t; end
      "irq_credit": begin gk_test_irq_credit t = new(); return t; end
      "reg_access": begin gk_test_reg_access t = new(); return t; end
      "peak_bound": begin gk_test_peak_bound t = new(); return t; end
      "init_status": begin gk_test_init_status t = new(); return t; end
      "cap_timing": begin gk_test_cap_timing t = new(); return t; end
      default: return null;
    endcase
  endfunction
