// Flow binding tests

  // Packet B joins flow f while packet A of another slice is still in it, at three spacings.
  // B is served in the binding of A, but leaves with its own tuser and is counted and released
  // against its own slice.
  class gk_test_slice_join extends gk_uc_test;
    localparam int unsigned FIRST_SLICE = 1;
    localparam int unsigned SECOND_SLICE = 2;
    localparam int unsigned JOIN_CLASS = 2;
    localparam int unsigned JOIN_BYTES = 200;
    localparam int unsigned FIRST_FLOW = 40;
    // Slice reservation for the burst that checks the release of every charge
    localparam int unsigned BURST_RESERVED = 8;
    localparam int unsigned FILLER_SLICE = 3;
    int unsigned burst_slices[2] = '{FIRST_SLICE, SECOND_SLICE};

    // Drive A and then B after the given idle cycles, with no other packet on s_axis
    task send_pair(int unsigned flow, int unsigned gap, output gk_packet first,
                   output gk_packet second);
      first = make_packet(flow, FIRST_SLICE, JOIN_CLASS, JOIN_BYTES, next_id++);
      second = make_packet(flow, SECOND_SLICE, JOIN_CLASS, JOIN_BYTES, next_id++);
      wait_source_idle();
      env.source.busy = 1;
      env.source.drive(first);
      repeat (gap) @(posedge env.vif.clk);
      env.source.drive(second);
      env.source.busy = 0;
    endtask

    // Check the spacing at s_axis and the egress order and tuser of both packets
    function void check_pair(int unsigned gap, gk_packet first, gk_packet second);
      gk_packet out[$];
      longint spacing;
      spacing = probe.received[second.id].first_cycle - probe.received[first.id].last_cycle - 1;
      if (spacing != gap)
        gk_log::error($sformatf("B accepted %0d cycles after the last beat of A, the case needs %0d",
                                spacing, gap));
      flow_order(first.flow, out);
      if (out.size() != 2 || out[0].id != first.id || out[1].id != second.id) begin
        gk_log::error($sformatf("flow %0d: %0d packets left, expected A then B", first.flow,
                                out.size()));
        return;
      end
      foreach (probe.sent[i]) begin
        if (probe.sent[i].id != second.id) continue;
        progress($sformatf("gap %0d: B left in cycle %0d with tuser slice %0d", gap,
                           probe.sent[i].first_cycle, probe.sent[i].slice));
        if (probe.sent[i].slice != SECOND_SLICE)
          gk_log::error($sformatf("gap %0d: B left with tuser slice %0d, its own slice is %0d", gap,
                                  probe.sent[i].slice, SECOND_SLICE));
      end
    endfunction

    task check_tx(int unsigned s, longint unsigned packets);
      longint unsigned bytes;
      longint unsigned count;
      regs.read_counter(TX_BASE + 16'(s) * 16'h10, bytes);
      regs.read_counter(TX_BASE + 16'(s) * 16'h10 + 16'h8, count);
      figure($sformatf("slice %0d: TX_BYTES %0d, TX_PKTS %0d, expected %0d and %0d", s, bytes,
                       count, packets * JOIN_BYTES, packets));
      if (bytes != packets * JOIN_BYTES || count != packets)
        gk_log::error($sformatf("slice %0d: TX_BYTES %0d and TX_PKTS %0d, expected %0d and %0d", s,
                                bytes, count, packets * JOIN_BYTES, packets));
    endtask

    // With the shared pool held at zero, a slice admits exactly its reservation, so one more
    // cell charged or released against it shows in the burst
    task reservation_burst(ref gk_packet burst[$]);
      regs.slice_write(FIRST_SLICE, S_RESERVED_CELLS, BURST_RESERVED);
      regs.slice_write(SECOND_SLICE, S_RESERVED_CELLS, BURST_RESERVED);
      regs.slice_write(FILLER_SLICE, S_RESERVED_CELLS, NUM_CELLS - 2 * BURST_RESERVED);
      regs.commit();
      env.sink.ready_pct = 0;
      foreach (burst_slices[k]) begin
        int unsigned s;
        s = burst_slices[k];
        for (int unsigned i = 0; i <= BURST_RESERVED; i++) begin
          gk_packet p;
          p = make_packet(FIRST_FLOW + 10 + s, s, JOIN_CLASS, JOIN_BYTES, next_id++);
          if (i == BURST_RESERVED) p.expected_drop = DROP_BUFFER;
          burst.push_back(p);
          env.source.push(p);
        end
      end
      wait_source_idle();
      env.wait_cycles(300);
      env.sink.ready_pct = 100;
      quiet_drain();
    endtask

    virtual task body();
      int unsigned gaps[$];
      int unsigned gap;
      gk_packet burst[$];
      bit [31:0] free_cells;
      max_cycles = 200000;
      expect_all_delivered = 1;
      env.ports.in_order = 1;
      env.source.rate = 0.0;
      if ($value$plusargs("JOIN_GAP=%d", gap)) gaps.push_back(gap);
      else gaps = '{0, 1, 2};
      start_test();

      // Send each pair on its own flow and let it drain
      foreach (gaps[i]) begin
        gk_packet first;
        gk_packet second;
        progress($sformatf("flow %0d: A on slice %0d, then B on slice %0d after %0d idle cycles",
                           FIRST_FLOW + i, FIRST_SLICE, SECOND_SLICE, gaps[i]));
        send_pair(FIRST_FLOW + i, gaps[i], first, second);
        quiet_drain();
        check_pair(gaps[i], first, second);
      end

      // Read the transmit counters of both slices and the free list
      check_tx(FIRST_SLICE, gaps.size());
      check_tx(SECOND_SLICE, gaps.size());
      regs.read(REG_FREE_CELLS, free_cells);
      figure($sformatf("FREE_CELLS %0d on the idle block, expected %0d", free_cells,
                       NUM_CELLS - INGRESS_SPARE_CELLS));
      if (free_cells != NUM_CELLS - INGRESS_SPARE_CELLS)
        gk_log::error($sformatf("FREE_CELLS %0d on the idle block, expected %0d", free_cells,
                                NUM_CELLS - INGRESS_SPARE_CELLS));

      // Offer each slice one packet more than its reservation with the egress stalled
      progress($sformatf("bursts of %0d one-cell packets on slices %0d and %0d, %0d cells reserved each, no shared pool",
                         BURST_RESERVED + 1, FIRST_SLICE, SECOND_SLICE, BURST_RESERVED));
      reservation_burst(burst);
      foreach (burst_slices[k]) begin
        int unsigned s;
        int unsigned out;
        longint unsigned drops;
        s = burst_slices[k];
        out = 0;
        foreach (env.ports.delivered[i])
          if (env.ports.delivered[i].flow == FIRST_FLOW + 10 + s) out++;
        regs.read_counter(DROP_BASE + 16'(s) * 16'h80 + 16'(DROP_BUFFER) * 16'h8, drops);
        figure($sformatf("slice %0d: %0d of %0d burst packets admitted, %0d BUFFER drops, expected %0d and 1",
                         s, out, BURST_RESERVED + 1, drops, BURST_RESERVED));
        if (out != BURST_RESERVED || drops != 1)
          gk_log::error($sformatf("slice %0d admitted %0d of its %0d reserved cells with %0d BUFFER drops",
                                  s, out, BURST_RESERVED, drops));
      end
      drain();
    endtask
  endclass

  // Flow binding tests by name
  function automatic gk_test queue_test(string name);
    case (name)
      "slice_join": begin gk_test_slice_join t = new(); return t; end
      default: return null;
    endcase
  endfunction
