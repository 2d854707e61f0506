// Egress unit testbench
`timescale 1ns / 1ps

module tb_egress;

  import gk_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned MAC_POOL = 256;
  localparam int unsigned FIRST_BEAT_CYCLES = 6;
  localparam int unsigned DECIDED_LIMIT = 32;

  // Credit return patterns
  typedef enum int {
    CREDIT_NONE,
    CREDIT_LINE,
    CREDIT_BURST,
    CREDIT_SINGLE
  } credit_mode_e;

  // Packet in flight through the bench
  typedef struct {
    int unsigned     id;
    longint unsigned dec_cycle;
    gk_pkt_t         pkt;
    int unsigned     beats;
    int unsigned     cells[$];
  } tb_pkt_t;

  // Clock, reset and slots
  logic clk;
  logic rst_n;
  logic wr_slot;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_slot <= 1'b1;
    end else begin
      wr_slot <= !wr_slot;
    end
  end

  // DUT signals
  logic                           dec_valid;
  logic                           dec_ready;
  gk_pkt_t                        dec;
  logic                           buf_rd_valid;
  logic      [         ROW_W-1:0] buf_rd_row;
  logic      [    ROW_DATA_W-1:0] buf_rd_data;
  logic      [    ROW_DATA_W-1:0] buf_rd_stage;
  logic                           link_rd_valid;
  logic      [        CELL_W-1:0] link_rd_cell;
  logic      [        CELL_W-1:0] link_rd_next;
  logic                           splice_valid;
  logic                           splice_ready;
  gk_chain_t                      splice;
  logic                           rel_valid;
  gk_occ_t                        rel;
  logic                           tx_valid;
  gk_tx_t                         tx;
  logic                           sent_cell;
  logic                           credit_overflow;
  logic      [        DATA_W-1:0] tdata;
  logic      [        KEEP_W-1:0] tkeep;
  logic                           tlast;
  logic      [   TUSER_OUT_W-1:0] tuser;
  logic                           tvalid;
  logic                           tready;
  logic                           credit_valid;
  logic      [CREDIT_UNITS_W-1:0] credit_units;

  gk_egress dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .dec_valid_i      (dec_valid),
      .dec_ready_o      (dec_ready),
      .dec_i            (dec),
      .wr_slot_i        (wr_slot),
      .buf_rd_valid_o   (buf_rd_valid),
      .buf_rd_row_o     (buf_rd_row),
      .buf_rd_data_i    (buf_rd_data),
      .link_rd_valid_o  (link_rd_valid),
      .link_rd_cell_o   (link_rd_cell),
      .link_rd_next_i   (link_rd_next),
      .splice_valid_o   (splice_valid),
      .splice_ready_i   (splice_ready),
      .splice_o         (splice),
      .rel_valid_o      (rel_valid),
      .rel_o            (rel),
      .tx_valid_o       (tx_valid),
      .tx_o             (tx),
      .sent_cell_o      (sent_cell),
      .credit_overflow_o(credit_overflow),
      .m_axis_tdata_o   (tdata),
      .m_axis_tkeep_o   (tkeep),
      .m_axis_tlast_o   (tlast),
      .m_axis_tuser_o   (tuser),
      .m_axis_tvalid_o  (tvalid),
      .m_axis_tready_i  (tready),
      .credit_valid_i   (credit_valid),
      .credit_units_i   (credit_units)
  );

  // Bench state
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned errors = 0;
  int unsigned next_id = 0;

  logic [ROW_DATA_W-1:0] buf_mem[NUM_ROWS];
  logic [CELL_W-1:0] link_mem[NUM_CELLS];
  int unsigned free_cells[$];

  tb_pkt_t to_send[$];
  tb_pkt_t sent[$];
  tb_pkt_t in_progress;
  bit in_packet;
  int unsigned beat_index;
  tb_pkt_t splice_expect[$];
  longint unsigned release_cycles[$];
  longint unsigned cell_cycles[$];
  tb_pkt_t release_expect[$];

  int unsigned dec_rate = 100;
  int unsigned dec_limit = 0;
  bit preload_decision = 1'b0;
  longint unsigned first_beat_latency;
  int unsigned ready_rate = 100;
  int unsigned splice_rate = 100;
  credit_mode_e credit_mode = CREDIT_NONE;
  longint unsigned returned_units;
  longint unsigned started_beats;
  longint unsigned completed;
  longint unsigned mac_backlog;
  int unsigned mac_phase;
  int unsigned first_return_units;
  int unsigned overflow_pulses;

  // Idle beat accounting for the read-ahead case
  bit count_idle;
  longint unsigned idle_beats;
  longint unsigned returned_history[$];

  function automatic void error(string msg);
    errors++;
    $display("[%0d] ERROR: %s", cycle, msg);
  endfunction

  // Build a packet in the buffer model
  function automatic bit make_packet(int unsigned len);
    tb_pkt_t p;
    int unsigned ncells;
    int unsigned beats;
    ncells = (len + CELL_BYTES - 1) / CELL_BYTES;
    beats  = (len + BEAT_BYTES - 1) / BEAT_BYTES;
    if (free_cells.size() < ncells) begin
      return 1'b0;
    end
    p.id    = next_id++;
    p.beats = beats;
    for (int c = 0; c < ncells; c++) begin
      int unsigned pick;
      pick = $urandom_range(free_cells.size() - 1);
      p.cells.push_back(free_cells[pick]);
      free_cells.delete(pick);
    end
    for (int c = 0; c < ncells; c++) begin
      link_mem[p.cells[c]] = (c + 1 < ncells) ? CELL_W'(p.cells[c+1]) : CELL_W'($urandom);
      for (int r = 0; r < ROWS_PER_CELL; r++) begin
        logic [ROW_DATA_W-1:0] row;
        for (int w = 0; w < ROW_DATA_W / 32; w++) begin
          row[w*32+:32] = $urandom;
        end
        buf_mem[{CELL_W'(p.cells[c]), 1'(r)}] = row;
      end
    end
    p.pkt.head        = CELL_W'(p.cells[0]);
    p.pkt.info.len    = LEN_W'(len);
    p.pkt.info.flow   = FLOW_W'($urandom);
    p.pkt.info.slice  = SLICE_W'($urandom);
    p.pkt.info.cls    = CLASS_W'($urandom);
    p.pkt.info.tail   = CELL_W'(p.cells[ncells-1]);
    p.pkt.info.ncells = PKT_CELLS_W'(ncells);
    to_send.push_back(p);
    return 1'b1;
  endfunction

  // Pick a length from 60 to 9,216 bytes, weighted to short packets
  function automatic int unsigned random_length();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 50) return $urandom_range(60, 256);
    if (pick < 80) return $urandom_range(257, 1518);
    return $urandom_range(1519, MAX_PKT_BYTES);
  endfunction

  // Expected beat of a packet
  function automatic logic [DATA_W-1:0] beat_data(tb_pkt_t p, int unsigned b);
    int unsigned cell_index;
    int unsigned row;
    cell_index = p.cells[b/4];
    row = (b / 2) % 2;
    return buf_mem[{CELL_W'(cell_index), 1'(row)}][(b%2)*DATA_W+:DATA_W];
  endfunction

  function automatic logic [KEEP_W-1:0] beat_keep(tb_pkt_t p, int unsigned b);
    int unsigned bytes;
    if (b + 1 < p.beats) return '1;
    bytes = int'(p.pkt.info.len) - BEAT_BYTES * (p.beats - 1);
    return KEEP_W'((65'(1) << bytes) - 1);
  endfunction

  // Serve buffer reads two cycles later and link reads one cycle later
  always @(posedge clk) begin
    if (buf_rd_valid) begin
      if (wr_slot) error("row read in a write slot");
      buf_rd_stage <= buf_mem[buf_rd_row];
    end else begin
      buf_rd_stage <= 'x;
    end
    buf_rd_data <= buf_rd_stage;
    if (link_rd_valid) begin
      if (wr_slot) error("link read in a write slot");
      link_rd_next <= link_mem[link_rd_cell];
    end else begin
      link_rd_next <= 'x;
    end
  end

  // Offer decisions
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // A preloaded decision is offered in the first cycle after reset
      if (preload_decision && (to_send.size() > 0)) begin
        dec_valid <= 1'b1;
        dec       <= to_send[0].pkt;
      end else begin
        dec_valid <= 1'b0;
        dec       <= '0;
      end
    end else begin
      if (dec_valid && dec_ready) begin
        tb_pkt_t p;
        p = to_send.pop_front();
        p.dec_cycle = cycle;
        sent.push_back(p);
      end
      if (!dec_valid || dec_ready) begin
        if ((to_send.size() > 0) && ($urandom_range(99) < dec_rate) &&
            ((dec_limit == 0) || (sent.size() + 32'(in_packet) < dec_limit))) begin
          dec_valid <= 1'b1;
          dec       <= to_send[0].pkt;
        end else begin
          dec_valid <= 1'b0;
        end
      end
    end
  end

  // Return credits, driven on the falling edge so that a return can meet the first cycle after reset
  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_valid <= 1'b0;
      credit_units <= '0;
      mac_phase    <= 0;
    end else begin
      int unsigned amount;
      amount = 0;
      if (first_return_units != 0) begin
        amount = first_return_units;
        first_return_units = 0;
      end else begin
        case (credit_mode)
          CREDIT_LINE: begin
            // Drain the MAC at 100 Gb/s against 204.8 Gb/s of beats
            if (mac_phase + 1000 >= 2048) begin
              mac_phase <= mac_phase + 1000 - 2048;
              if (mac_backlog > 0) begin
                mac_backlog--;
                amount = 1;
              end
            end else begin
              mac_phase <= mac_phase + 1000;
            end
          end
          CREDIT_BURST: begin
            if ((returned_units < started_beats + 2000) && ($urandom_range(99) < 10)) begin
              amount = $urandom_range(1, 255);
            end
          end
          CREDIT_SINGLE: begin
            if ((returned_units < started_beats + 300) && ($urandom_range(1))) begin
              amount = 1;
            end
          end
          default: amount = 0;
        endcase
      end
      credit_valid <= (amount != 0);
      credit_units <= CREDIT_UNITS_W'(amount);
    end
  end

  // Take beats and check them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tready <= 1'b0;
    end else begin
      tready <= ($urandom_range(99) < ready_rate);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      longint unsigned allowed;

      // Count returned credits
      if (credit_valid) begin
        returned_units += credit_units;
      end
      returned_history.push_back(returned_units);
      if (returned_history.size() > 4) void'(returned_history.pop_front());

      // Count idle beats while credits allow
      if (count_idle && !tvalid) begin
        allowed = returned_history[0] - started_beats;
        if (in_packet || ((sent.size() > 0) && (allowed >= sent[0].beats))) begin
          idle_beats++;
          if (idle_beats < 12)
            $display(
                "[%0d] idle: in_packet %0d allowed %0d next %0d credit %0d data %0d active %0d info_empty %0d skid %0d",
                cycle,
                in_packet,
                allowed,
                sent.size() ? sent[0].beats : 0,
                dut.u_out.credit_q,
                dut.u_data.count_q,
                dut.u_out.active_q,
                dut.u_out.info_valid_i,
                dut.u_out.skid_count
            );
        end
      end

      if (credit_overflow) overflow_pulses++;

      if (tvalid && tready) begin
        gk_tuser_out_t user;
        if (!in_packet) begin
          if (sent.size() == 0) begin
            error("beat without a decision");
          end else begin
            in_progress = sent.pop_front();
            in_packet   = 1'b1;
            beat_index  = 0;
            started_beats += in_progress.beats;
            first_beat_latency = cycle - in_progress.dec_cycle;
            if (started_beats > returned_units) begin
              error($sformatf("packet %0d started without credit", in_progress.id));
            end
            user = tuser;
            if ((user.flow != TU_FLOW_W'(in_progress.pkt.info.flow)) ||
                (user.slice != TU_SLICE_W'(in_progress.pkt.info.slice)) ||
                (user.cls != in_progress.pkt.info.cls) ||
                (user.length != in_progress.pkt.info.len) || (user.reserved != '0)) begin
              error($sformatf("packet %0d tuser %h", in_progress.id, tuser));
            end
          end
        end else if (tuser != '0) begin
          error("tuser set after the first beat");
        end
        if (in_packet) begin
          logic [KEEP_W-1:0] keep;
          logic [DATA_W-1:0] data;
          keep = beat_keep(in_progress, beat_index);
          data = beat_data(in_progress, beat_index);
          if (tkeep != keep) begin
            error(
                $sformatf(
                "packet %0d beat %0d tkeep %h expected %h", in_progress.id, beat_index, tkeep, keep
                ));
          end
          for (int b = 0; b < BEAT_BYTES; b++) begin
            if (keep[b] && (tdata[8*b+:8] !== data[8*b+:8])) begin
              error($sformatf("packet %0d beat %0d byte %0d", in_progress.id, beat_index, b));
              break;
            end
          end
          if (tlast != (beat_index + 1 == in_progress.beats)) begin
            error($sformatf("packet %0d beat %0d tlast %0d", in_progress.id, beat_index, tlast));
          end
          if (tlast || ((beat_index + 1) * BEAT_BYTES % CELL_BYTES == 0)) begin
            cell_cycles.push_back(cycle + 1);
          end
          beat_index++;
          if (credit_mode == CREDIT_LINE) mac_backlog++;
          if (tlast) begin
            in_packet = 1'b0;
            completed++;
            splice_expect.push_back(in_progress);
            release_expect.push_back(in_progress);
            release_cycles.push_back(cycle + 1);
          end
        end
      end

      // Check release and transmit events in the next cycle
      if (rel_valid != tx_valid) error("release and transmit events differ");
      if (release_cycles.size() > 0 && release_cycles[0] == cycle) begin
        tb_pkt_t p;
        p = release_expect.pop_front();
        void'(release_cycles.pop_front());
        if (!rel_valid) begin
          error($sformatf("packet %0d release missing", p.id));
        end else begin
          if ((rel.flow != p.pkt.info.flow) || (rel.slice != p.pkt.info.slice) ||
              (rel.ncells != p.pkt.info.ncells)) begin
            error($sformatf("packet %0d release fields", p.id));
          end
          if ((tx.slice != p.pkt.info.slice) || (tx.len != p.pkt.info.len)) begin
            error($sformatf("packet %0d transmit fields", p.id));
          end
        end
      end else if (rel_valid) begin
        error("unexpected release");
      end

      // Check each cell report in the cycle after the last beat of its cell
      if (cell_cycles.size() > 0 && cell_cycles[0] == cycle) begin
        void'(cell_cycles.pop_front());
        if (!sent_cell) error("cell report missing");
      end else if (sent_cell) begin
        error("unexpected cell report");
      end

      // Take chains back into the free pool
      if (splice_valid && splice_ready) begin
        if (splice_expect.size() == 0) begin
          error("unexpected splice");
        end else begin
          tb_pkt_t p;
          p = splice_expect.pop_front();
          if ((splice.head != p.pkt.head) || (splice.tail != p.pkt.info.tail) ||
              (splice.ncells != p.pkt.info.ncells)) begin
            error($sformatf("packet %0d splice %p", p.id, splice));
          end
          foreach (p.cells[c]) free_cells.push_back(p.cells[c]);
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      splice_ready <= 1'b0;
    end else begin
      splice_ready <= ($urandom_range(99) < splice_rate);
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR: watchdog expired at cycle %0d", cycle);
      $display("  to_send %0d sent %0d completed %0d returned %0d started %0d free %0d backlog %0d",
               to_send.size(), sent.size(), completed, returned_units, started_beats,
               free_cells.size(), mac_backlog);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // Put every cell back in the pool and clear bench queues
  task automatic reset_model();
    free_cells.delete();
    for (int c = 0; c < NUM_CELLS; c++) free_cells.push_back(c);
    to_send.delete();
    sent.delete();
    splice_expect.delete();
    release_expect.delete();
    release_cycles.delete();
    cell_cycles.delete();
    in_packet       = 1'b0;
    returned_units  = 0;
    started_beats   = 0;
    completed       = 0;
    mac_backlog     = 0;
    count_idle      = 1'b0;
    idle_beats      = 0;
    overflow_pulses = 0;
  endtask

  // Reset with a return of amount in the first cycle after it
  task automatic apply_reset(int unsigned amount);
    #0.3 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    reset_model();
    first_return_units = amount;
    rst_n <= 1'b1;
  endtask

  task automatic wait_done(int unsigned total, int unsigned limit);
    longint unsigned start;
    start = cycle;
    while ((completed < total || splice_expect.size() > 0) && (cycle - start < limit)) begin
      @(posedge clk);
    end
    if (completed < total) begin
      error($sformatf("only %0d of %0d packets left", completed, total));
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic finish_test(string name, int unsigned errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("[%0d] PASS %s", cycle, name);
    end else begin
      failed++;
      $display("[%0d] FAIL %s", cycle, name);
    end
  endtask

  // Random traffic under one credit pattern
  task automatic run_random(string name, credit_mode_e mode, int unsigned count,
                            int unsigned ready_pct);
    int unsigned errors_before;
    int unsigned made;
    errors_before = errors;
    $display("[%0d] RUN %s: %0d packets", cycle, name, count);
    apply_reset(mode == CREDIT_LINE ? 255 : 0);
    credit_mode = mode;
    ready_rate  = ready_pct;
    dec_rate    = 70;
    splice_rate = 60;
    if (mode == CREDIT_LINE) begin
      @(posedge clk);
      first_return_units = MAC_POOL - 255;
    end
    made = 0;
    while (made < count) begin
      if (to_send.size() < 16 && make_packet(random_length())) begin
        made++;
      end else begin
        @(posedge clk);
      end
      if (made % 100 == 0 && made > 0 && to_send.size() == 0) begin
        $display("[%0d]   %0d packets made, %0d sent", cycle, made, completed);
      end
    end
    wait_done(count, 400_000);
    finish_test(name, errors_before);
  endtask

  // A decision and a credit return in the first cycle after reset are both taken
  task automatic run_first_cycle_credit();
    int unsigned errors_before;
    errors_before = errors;
    $display("[%0d] RUN decision and credit return in the first cycle after reset", cycle);
    #0.3 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    reset_model();
    credit_mode = CREDIT_NONE;
    ready_rate  = 100;
    dec_rate    = 100;
    splice_rate = 100;
    void'(make_packet(7 * 64));
    void'(make_packet(64));
    preload_decision = 1'b1;
    @(posedge clk);
    first_return_units = 7;
    rst_n <= 1'b1;
    @(posedge clk);
    @(negedge clk);
    preload_decision = 1'b0;
    if (sent.size() != 1 || sent[0].dec_cycle != cycle - 1)
      error("decision not taken in the first cycle");
    wait_done(1, 200);
    $display("[%0d]   decision to first beat: %0d cycles", cycle, first_beat_latency);
    if (first_beat_latency != FIRST_BEAT_CYCLES)
      error($sformatf("first beat latency differs from %0d cycles", FIRST_BEAT_CYCLES));
    repeat (50) @(posedge clk);
    if (completed != 1) error("second packet sent without credit");
    first_return_units = 1;
    wait_done(2, 200);
    $display("[%0d]   decision to first beat after a credit wait: %0d cycles", cycle,
             first_beat_latency);
    finish_test("first-cycle decision and credit", errors_before);
  endtask

  // Long packet, then 3-beat packets at line-rate credits. Maximum-size packets go first so
  // that the egress is credit-limited, as in steady state, before idle beats are counted.
  task automatic run_read_ahead();
    int unsigned errors_before;
    int unsigned shorts;
    int unsigned fillers;
    errors_before = errors;
    shorts = 150;
    fillers = 4;
    $display("[%0d] RUN long packet then %0d 3-beat packets at line-rate credits", cycle, shorts);
    apply_reset(255);
    credit_mode = CREDIT_LINE;
    ready_rate  = 100;
    dec_rate    = 100;
    splice_rate = 100;
    @(posedge clk);
    first_return_units = MAC_POOL - 255;
    for (int i = 0; i < fillers; i++) void'(make_packet(MAX_PKT_BYTES));
    void'(make_packet(1500));
    for (int i = 0; i < shorts; i++) begin
      while (!make_packet($urandom_range(129, 192))) @(posedge clk);
      while (to_send.size() > 16) @(posedge clk);
      if (completed >= fillers && !count_idle) begin
        count_idle = 1'b1;
        $display("[%0d]   counting idle beats from here", cycle);
      end
    end
    while (completed < fillers) @(posedge clk);
    count_idle = 1'b1;
    wait_done(shorts + fillers + 1, 100_000);
    count_idle = 1'b0;
    $display("[%0d]   idle beats while credits allowed: %0d", cycle, idle_beats);
    if (idle_beats != 0) error($sformatf("%0d idle beats while credits allowed", idle_beats));
    finish_test("read-ahead", errors_before);
  endtask

  // Reset while a packet is being sent
  task automatic run_mid_packet_reset();
    int unsigned errors_before;
    errors_before = errors;
    $display("[%0d] RUN reset in mid-packet", cycle);
    apply_reset(255);
    credit_mode = CREDIT_BURST;
    ready_rate  = 80;
    dec_rate    = 100;
    splice_rate = 100;
    void'(make_packet(200));
    void'(make_packet(MAX_PKT_BYTES));
    void'(make_packet(300));
    while (!(in_packet && in_progress.beats > 100 && beat_index > 10)) @(posedge clk);
    $display("[%0d]   reset at beat %0d of packet %0d", cycle, beat_index, in_progress.id);
    #0.3 rst_n = 1'b0;
    #0.1;
    if (tvalid) error("tvalid high in reset");
    repeat (2) @(posedge clk);
    if (tvalid) error("tvalid high in reset");
    reset_model();
    first_return_units = 20;
    rst_n <= 1'b1;
    @(posedge clk);
    if (tvalid) error("tvalid after reset without a decision");
    void'(make_packet(1000));
    void'(make_packet(60));
    wait_done(2, 2000);
    finish_test("mid-packet reset", errors_before);
  endtask

  // Saturate the credit counter
  task automatic run_overflow();
    int unsigned errors_before;
    errors_before = errors;
    $display("[%0d] RUN credit counter overflow", cycle);
    apply_reset(0);
    credit_mode = CREDIT_NONE;
    ready_rate  = 100;
    dec_rate    = 100;
    splice_rate = 100;
    for (int i = 0; i < 260; i++) begin
      first_return_units = 255;
      @(posedge clk);
    end
    repeat (3) @(posedge clk);
    $display("[%0d]   %0d overflow pulses for 260 returns of 255", cycle, overflow_pulses);
    if (overflow_pulses != 3) error($sformatf("%0d overflow pulses, expected 3", overflow_pulses));
    // A saturated counter still covers 432 beats, a wrapped one only 254
    for (int i = 0; i < 3; i++) void'(make_packet(MAX_PKT_BYTES));
    wait_done(3, 3000);
    finish_test("credit overflow", errors_before);
  endtask

  // One-beat backlog held back by credits, then one large return. Decisions are offered only
  // while fewer than DECIDED_LIMIT packets wait, as the scheduler does with one-cell packets,
  // so new infos are pushed while the info FIFO drains.
  task automatic run_info_backlog(int unsigned count);
    int unsigned errors_before;
    longint unsigned last_taken;
    errors_before = errors;
    $display("[%0d] RUN %0d one-beat packets without credit, then 255 units at once", cycle,
             count);
    apply_reset(0);
    credit_mode = CREDIT_NONE;
    ready_rate  = 100;
    dec_rate    = 100;
    dec_limit   = DECIDED_LIMIT;
    splice_rate = 100;
    for (int i = 0; i < count; i++) void'(make_packet(60));

    // Fill the decided limit, then hold the credit back a while
    while (sent.size() < dec_limit) @(posedge clk);
    last_taken = cycle;
    $display("[%0d]   %0d decisions taken, %0d infos waiting", cycle, sent.size(),
             dut.info_count);
    while (cycle < last_taken + 300) @(posedge clk);
    first_return_units = 255;
    wait_done(count, 2000);
    dec_limit = 0;
    finish_test($sformatf("%0d-packet info backlog", count), errors_before);
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    first_return_units = 0;
    reset_model();
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    run_first_cycle_credit();
    run_random("random at line-rate credits", CREDIT_LINE, 300, 100);
    run_random("random with credit bursts and backpressure", CREDIT_BURST, 300, 60);
    run_random("random with single-unit credits", CREDIT_SINGLE, 150, 80);
    run_read_ahead();
    run_mid_packet_reset();
    run_overflow();
    run_info_backlog(56);
    run_info_backlog(64);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
