// Ingress unit testbench

module tb_ingress;
  import gk_pkg::*;

  // Latencies stated in the ingress specification, in cycles after the accepting edge
  localparam int unsigned REQUEST_LATENCY = 6;
  localparam int unsigned FATE_DROP_LATENCY = 11;
  localparam int unsigned FINISH_LATENCY = 26;
  localparam int unsigned SLOT_FINISH_LATENCY = 19;
  localparam int unsigned ADMIT_LATENCY = 3;
  localparam int unsigned DROP_SLACK = 3;
  localparam int unsigned AFTER_AFULL_LIMIT = 14;
  localparam int unsigned AFTER_DROP_AFULL_LIMIT = 16;
  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned HEADER_VIEW = 98;
  localparam int unsigned MAX_PRINTS = 40;

  typedef enum int {
    ADMIT_RANDOM,
    ADMIT_YES,
    ADMIT_FLOW_CAP,
    ADMIT_BUFFER
  } admit_policy_e;

  // Frame under test with its expected outcome
  class packet_c;
    int unsigned                id;
    byte unsigned               data           [];
    bit            [KEEP_W-1:0] keep           [];
    gk_tuser_in_t               user;
    admit_policy_e              policy;
    string                      label;
    gk_drop_e                   pre_reason;
    int                         bad_beat;
    bit                         has_seq;
    bit            [      15:0] seq;
    longint                     decision_cycle;
    longint                     tlast_cycle;
    longint                     slot_cycle;
    bit                         single;
    bit                         admitted;
    gk_drop_e                   admit_reason;
    gk_ro_cfg_t                 ro_cfg;

    function int beats();
      return keep.size();
    endfunction
  endclass

  // Frame recipe
  typedef struct {
    bit vlan;
    bit ipv6;
    int ihl;
    int payload;
    bit ext;
    bit seq_flag;
    bit npdu;
    bit [15:0] seq;
    int pad_to;
  } recipe_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned prints = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("watchdog expired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // Record one check
  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (prints < MAX_PRINTS) begin
        $display("[%0d] FAIL %s", cycle, what);
        prints++;
      end
    end
  endfunction

  // Design under test
  logic        [    DATA_W-1:0] s_tdata;
  logic        [    KEEP_W-1:0] s_tkeep;
  logic                         s_tlast;
  logic        [TUSER_IN_W-1:0] s_tuser;
  logic                         s_tvalid;
  logic                         s_tready;
  logic                         init_done;
  logic                         stream_open;
  logic                         adm_req_valid;
  logic                         adm_req_ready;
  gk_occ_t                      adm_req;
  logic                         adm_rsp_valid;
  gk_adm_rsp_t                  adm_rsp;
  logic                         adm_rel_afull;
  logic                         rel_valid;
  gk_occ_t                      rel;
  logic                         wr_slot;
  logic                         alloc_valid;
  logic        [    CELL_W-1:0] alloc_cell;
  logic                         alloc_pop;
  logic                         link_wr_valid;
  logic        [    CELL_W-1:0] link_wr_cell;
  logic        [    CELL_W-1:0] link_wr_next;
  logic                         buf_wr_valid;
  logic        [     ROW_W-1:0] buf_wr_row;
  logic        [ROW_DATA_W-1:0] buf_wr_data;
  logic                         splice_valid;
  logic                         splice_ready;
  gk_chain_t                    splice;
  logic                         desc_valid;
  gk_desc_t                     desc;
  logic                         desc_afull;
  logic                         pinfo_wr_valid;
  logic        [    CELL_W-1:0] pinfo_wr_head;
  gk_pinfo_t                    pinfo_wr;
  logic                         drop_valid;
  gk_drop_t                     drop;
  logic                         drop_afull;

  gk_ingress u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axis_tdata_i  (s_tdata),
      .s_axis_tkeep_i  (s_tkeep),
      .s_axis_tlast_i  (s_tlast),
      .s_axis_tuser_i  (s_tuser),
      .s_axis_tvalid_i (s_tvalid),
      .s_axis_tready_o (s_tready),
      .init_done_i     (init_done),
      .open_o          (stream_open),
      .adm_req_valid_o (adm_req_valid),
      .adm_req_ready_i (adm_req_ready),
      .adm_req_o       (adm_req),
      .adm_rsp_valid_i (adm_rsp_valid),
      .adm_rsp_i       (adm_rsp),
      .adm_rel_afull_i (adm_rel_afull),
      .rel_valid_o     (rel_valid),
      .rel_o           (rel),
      .wr_slot_i       (wr_slot),
      .alloc_valid_i   (alloc_valid),
      .alloc_cell_i    (alloc_cell),
      .alloc_pop_o     (alloc_pop),
      .link_wr_valid_o (link_wr_valid),
      .link_wr_cell_o  (link_wr_cell),
      .link_wr_next_o  (link_wr_next),
      .buf_wr_valid_o  (buf_wr_valid),
      .buf_wr_row_o    (buf_wr_row),
      .buf_wr_data_o   (buf_wr_data),
      .splice_valid_o  (splice_valid),
      .splice_ready_i  (splice_ready),
      .splice_o        (splice),
      .desc_valid_o    (desc_valid),
      .desc_o          (desc),
      .desc_afull_i    (desc_afull),
      .pinfo_wr_valid_o(pinfo_wr_valid),
      .pinfo_wr_head_o (pinfo_wr_head),
      .pinfo_wr_o      (pinfo_wr),
      .drop_valid_o    (drop_valid),
      .drop_o          (drop),
      .drop_afull_i    (drop_afull)
  );

  // Stress knobs, changed per phase
  int unsigned gap_percent = 0;
  int unsigned afull_percent = 0;
  int unsigned alloc_stall_percent = 0;
  int unsigned splice_stall_percent = 0;
  int unsigned admit_percent = 80;
  bit          hold_afull = 1'b0;

  // Check the open mark, high from the cycle tready first rises and never low again
  OpenWithReady_A :
  assert property (@(posedge clk) disable iff (!rst_n) s_tready |-> stream_open);
  OpenHeld_A :
  assert property (@(posedge clk) disable iff (!rst_n) $past(stream_open) |-> stream_open);
  OpenNotEarly_A :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(stream_open) |-> s_tready);

  // Write slots alternate from the first cycle after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_slot <= 1'b1;
    end else begin
      wr_slot <= !wr_slot;
    end
  end

  // Buffer manager model
  int unsigned                  free_mem           [NUM_CELLS];
  int unsigned                  free_head = 0;
  int unsigned                  free_count = 0;
  bit                           cell_taken         [NUM_CELLS];
  bit          [    CELL_W-1:0] link_mem           [NUM_CELLS];
  bit          [ROW_DATA_W-1:0] row_mem            [int unsigned];
  logic                         alloc_stall = 1'b0;

  assign alloc_valid = (free_count != 0) && !alloc_stall;
  assign alloc_cell  = CELL_W'(free_mem[free_head]);

  function automatic void fill_free_list();
    int unsigned order[NUM_CELLS];
    for (int i = 0; i < NUM_CELLS; i++) begin
      order[i] = i;
      cell_taken[i] = 1'b0;
    end
    for (int i = NUM_CELLS - 1; i > 0; i--) begin
      int unsigned j = $urandom_range(i);
      int unsigned t = order[i];
      order[i] = order[j];
      order[j] = t;
    end
    for (int i = 0; i < NUM_CELLS; i++) begin
      free_mem[i] = order[i];
    end
    free_head  = 0;
    free_count = NUM_CELLS;
    row_mem.delete();
  endfunction

  function automatic void free_cell(int unsigned cell_index);
    check(cell_taken[cell_index], $sformatf("freed cell %0d was taken", cell_index));
    cell_taken[cell_index] = 1'b0;
    free_mem[(free_head+free_count)%NUM_CELLS] = cell_index;
    free_count++;
  endfunction

  // Walk a chain of cells through the link model
  function automatic void walk_chain(int unsigned head, int unsigned count,
                                     output int unsigned cells[$]);
    int unsigned cell_index = head;
    cells = {};
    for (int i = 0; i < count; i++) begin
      cells.push_back(cell_index);
      cell_index = link_mem[cell_index];
    end
  endfunction

  // Scoreboard queues
  packet_c request_expect[$];
  packet_c finish_expect [$];
  packet_c splice_expect [$];
  typedef struct {
    gk_drop_t event_value;
    longint due;
    int unsigned id;
  } drop_expect_t;
  drop_expect_t drop_expect[$];
  typedef struct {
    longint      due;
    gk_adm_rsp_t answer;
  } answer_t;
  answer_t answers[$];

  // Reason tally, write slack and timing mode
  int unsigned reason_seen[NUM_DROP_REASONS];
  longint row_write_cycle[int unsigned];
  longint min_write_slack = 1_000_000;
  bit strict_timing = 1'b1;
  longint rows_written = 0;
  longint rows_expected = 0;
  logic [3:0] hold_reasons_q = '0;

  // Afull measurement
  longint desc_rise = -1;
  longint rel_rise = -1;
  longint drop_rise = -1;
  int unsigned desc_after = 0;
  int unsigned rel_after = 0;
  int unsigned drop_after = 0;
  int unsigned desc_after_max = 0;
  int unsigned rel_after_max = 0;
  int unsigned drop_after_max = 0;
  int unsigned slot_bound = 0;

  function automatic void expect_drop(packet_c p, gk_drop_e reason, longint due);
    drop_expect_t entry;
    entry.event_value.slice = (reason == DROP_TUSER) ? '0 : SLICE_W'(p.user.slice);
    entry.event_value.reason = reason;
    entry.due = due;
    entry.id = p.id;
    drop_expect.push_back(entry);
  endfunction

  // Output monitors
  always @(posedge clk) begin
    packet_c p;
    gk_adm_rsp_t answer;
    longint due_request;
    longint due_finish;
    int unsigned cells[$];
    int unsigned written_cells;
    int found;
    if (rst_n) begin
      // Drive the admission answers
      adm_rsp_valid <= 1'b0;
      if (answers.size() != 0 && answers[0].due == cycle + 1) begin
        adm_rsp_valid <= 1'b1;
        adm_rsp <= answers[0].answer;
        answers.pop_front();
      end

      // Check requests
      if (adm_req_valid && adm_req_ready) begin
        if (request_expect.size() == 0) begin
          check(0, "request without a packet");
        end else begin
          p = request_expect.pop_front();
          due_request = p.decision_cycle + REQUEST_LATENCY + (p.single ? 1 : 0);
          check(adm_req.flow == FLOW_W'(p.user.flow), $sformatf("request flow of %s", p.label));
          check(adm_req.slice == SLICE_W'(p.user.slice), $sformatf("request slice of %s", p.label));
          check(adm_req.ncells == cells_for_len(p.user.length), $sformatf(
                "request cells of %s", p.label));
          check(!strict_timing || cycle == due_request, $sformatf(
                "request of %s at %0d, expected %0d", p.label, cycle, due_request));
          if (!strict_timing) due_request = cycle;
          p.slot_cycle = cycle;
          case (p.policy)
            ADMIT_YES: answer = '{admit: 1'b1, reason: DROP_NONE, ro_cfg: '0};
            ADMIT_FLOW_CAP: answer = '{admit: 1'b0, reason: DROP_FLOW_CAP, ro_cfg: '0};
            ADMIT_BUFFER: answer = '{admit: 1'b0, reason: DROP_BUFFER, ro_cfg: '0};
            default: begin
              if ($urandom_range(99) < admit_percent) begin
                answer = '{admit: 1'b1, reason: DROP_NONE, ro_cfg: '0};
              end else if ($urandom_range(1) == 0) begin
                answer = '{admit: 1'b0, reason: DROP_FLOW_CAP, ro_cfg: '0};
              end else begin
                answer = '{admit: 1'b0, reason: DROP_BUFFER, ro_cfg: '0};
              end
            end
          endcase
          // Give every answer its own reordering settings for the descriptor to carry
          answer.ro_cfg.reorder_enable = 1'($urandom_range(1));
          answer.ro_cfg.held_cap = CELL_CNT_W'($urandom_range(NUM_CELLS));
          answer.ro_cfg.timeout_ticks = TIMEOUT_W'($urandom_range(63));
          p.ro_cfg = answer.ro_cfg;
          answers.push_back('{due: cycle + ADMIT_LATENCY, answer: answer});
          p.admitted = answer.admit;
          p.admit_reason = answer.reason;
          if (answer.admit) begin
            finish_expect.push_back(p);
          end else begin
            expect_drop(p, answer.reason, due_request + FATE_DROP_LATENCY - REQUEST_LATENCY);
          end
        end
      end

      // Model the free list
      if (alloc_pop) begin
        check(alloc_valid, "pop while no cell offered");
        if (free_count != 0) begin
          check(!cell_taken[free_mem[free_head]], "popped a cell twice");
          cell_taken[free_mem[free_head]] = 1'b1;
          free_head = (free_head + 1) % NUM_CELLS;
          free_count--;
        end
      end
      if (link_wr_valid) begin
        check(cell_taken[link_wr_cell] && cell_taken[link_wr_next], "link write on a free cell");
        link_mem[link_wr_cell] = link_wr_next;
      end
      if (buf_wr_valid) begin
        check(wr_slot, "buffer write outside a write slot");
        check(cell_taken[buf_wr_row[ROW_W-1:1]], "buffer write to a free cell");
        row_mem[buf_wr_row] = buf_wr_data;
        row_write_cycle[buf_wr_row] = cycle;
        rows_written++;
      end

      // Check descriptors and packet info
      if (desc_valid || rel_valid || pinfo_wr_valid) begin
        check(desc_valid == pinfo_wr_valid, "descriptor and packet info apart");
        check(!(desc_valid && rel_valid), "descriptor and release together");
        if (finish_expect.size() == 0) begin
          check(0, "descriptor or release without a packet");
        end else begin
          p = finish_expect.pop_front();
          due_finish = p.tlast_cycle + FINISH_LATENCY;
          if (p.slot_cycle + SLOT_FINISH_LATENCY > due_finish) begin
            due_finish = p.slot_cycle + SLOT_FINISH_LATENCY;
            slot_bound++;
          end
          check(cycle == due_finish, $sformatf(
                "outcome of %s at %0d, expected %0d", p.label, cycle, due_finish));
          if (p.bad_beat < 0) begin
            check(desc_valid, $sformatf("descriptor for %s", p.label));
            if (desc_valid) begin
              check_descriptor(p);
            end
          end else begin
            check(rel_valid, $sformatf("release for %s", p.label));
            if (rel_valid) begin
              check(
                  rel.flow == FLOW_W'(p.user.flow) && rel.slice == SLICE_W'(p.user.slice) &&
                    rel.ncells == cells_for_len(
                  p.user.length), $sformatf("release fields of %s", p.label));
              splice_expect.push_back(p);
              expect_drop(p, DROP_LENGTH, cycle);
            end
          end
        end
      end

      // Check spliced chains and hand the cells back
      if (splice_valid && splice_ready) begin
        if (splice_expect.size() == 0) begin
          check(0, "splice without a packet");
        end else begin
          p = splice_expect.pop_front();
          written_cells = (p.bad_beat + 3) / 4;
          check(splice.ncells == PKT_CELLS_W'(written_cells), $sformatf(
                "splice of %s has %0d cells, expected %0d", p.label, splice.ncells, written_cells));
          check(splice.ncells <= cells_for_len(p.user.length), $sformatf(
                "cells beyond admission in %s", p.label));
          rows_expected += (p.bad_beat + 1) / 2;
          walk_chain(splice.head, splice.ncells, cells);
          check(cells[cells.size()-1] == splice.tail, $sformatf("splice tail of %s", p.label));
          foreach (cells[i]) begin
            free_cell(cells[i]);
          end
        end
      end

      // Match drop events
      if (drop_valid) begin
        found = -1;
        foreach (drop_expect[i]) begin
          if (found < 0 && drop_expect[i].event_value == drop && (!strict_timing ||
              (cycle >= drop_expect[i].due && cycle <= drop_expect[i].due + DROP_SLACK))) begin
            found = i;
          end
        end
        check(found >= 0, $sformatf(
              "drop event slice %0d reason %s unexpected", drop.slice, drop.reason.name()));
        if (found >= 0) begin
          drop_expect.delete(found);
        end
        reason_seen[drop.reason]++;
      end
      foreach (drop_expect[i]) begin
        if (strict_timing && cycle > drop_expect[i].due + DROP_SLACK) begin
          check(0, $sformatf(
                "drop %s of packet %0d missing",
                drop_expect[i].event_value.reason.name(),
                drop_expect[i].id
                ));
          drop_expect.delete(i);
          break;
        end
      end

      // Check that no beat is taken after a cycle with a hold reason
      if (s_tvalid && s_tready) begin
        check(hold_reasons_q == '0, "beat accepted after an almost-full or before init done");
      end
      hold_reasons_q <= {desc_afull, adm_rel_afull, drop_afull, !init_done};

      // Measure transfers after each almost-full rises
      if (desc_afull && desc_rise < 0) desc_rise = cycle;
      if (!desc_afull) desc_rise = -1;
      if (adm_rel_afull && rel_rise < 0) rel_rise = cycle;
      if (!adm_rel_afull) rel_rise = -1;
      if (drop_afull && drop_rise < 0) drop_rise = cycle;
      if (!drop_afull) drop_rise = -1;
      desc_after = (desc_rise < 0) ? 0 : desc_after + int'(desc_valid);
      rel_after  = (rel_rise < 0) ? 0 : rel_after + int'(rel_valid);
      drop_after = (drop_rise < 0) ? 0 : drop_after + int'(drop_valid);
      if (desc_after > desc_after_max) desc_after_max = desc_after;
      if (rel_after > rel_after_max) rel_after_max = rel_after;
      if (drop_after > drop_after_max) drop_after_max = drop_after;
    end
  end

  // Compare a descriptor with the frame and read the frame back from the buffer model
  function automatic void check_descriptor(packet_c p);
    int unsigned cells[$];
    int unsigned expect_cells = cells_for_len(p.user.length);
    bit ok = 1'b1;
    check(
        desc.len == p.user.length && desc.flow == FLOW_W'(p.user.flow) &&
          desc.slice == SLICE_W'(p.user.slice) && desc.cls == p.user.cls &&
          desc.ctx == CTX_W'(p.user.ctx) && desc.reorder_en == p.user.reorder_en,
        $sformatf("descriptor tuser fields of %s", p.label));
    check(desc.has_seq == p.has_seq && (!p.has_seq || desc.seq == p.seq), $sformatf(
          "descriptor sequence of %s", p.label));
    check(desc.ncells == PKT_CELLS_W'(expect_cells), $sformatf("descriptor cells of %s", p.label));
    check(desc.ro_cfg == p.ro_cfg, $sformatf("reordering settings carried by %s", p.label));
    check(pinfo_wr_head == desc.head && pinfo_wr.tail == desc.tail, $sformatf(
          "packet info cells of %s", p.label));
    check(
        pinfo_wr.ncells == desc.ncells && pinfo_wr.len == desc.len && pinfo_wr.flow == desc.flow &&
          pinfo_wr.slice == desc.slice && pinfo_wr.cls == desc.cls,
        $sformatf("packet info fields of %s", p.label));
    rows_expected += (p.beats() + 1) / 2;
    walk_chain(desc.head, desc.ncells, cells);
    check(cells[cells.size()-1] == desc.tail, $sformatf("descriptor tail of %s", p.label));
    for (int b = 0; b < p.beats(); b++) begin
      int unsigned row = {cells[b/4], 1'(b / 2)};
      bit [ROW_DATA_W-1:0] content = row_mem.exists(row) ? row_mem[row] : '0;
      if (strict_timing && row_write_cycle.exists(
              row
          ) && cycle - row_write_cycle[row] < min_write_slack) begin
        min_write_slack = cycle - row_write_cycle[row];
      end
      for (int j = 0; j < BEAT_BYTES; j++) begin
        if (p.keep[b][j] && content[(b%2)*DATA_W+8*j+:8] != p.data[b*BEAT_BYTES+j]) begin
          ok = 1'b0;
        end
      end
    end
    if (p.beats() % 2 == 1) begin
      int unsigned last_row = {cells[(p.beats()-1)/4], 1'((p.beats() - 1) / 2)};
      ok &= row_mem.exists(last_row) && (row_mem[last_row][ROW_DATA_W-1:DATA_W] == '0);
    end
    check(ok, $sformatf("buffer contents of %s", p.label));
    foreach (cells[i]) begin
      free_cell(cells[i]);
    end
  endfunction

  // Stall the sinks and the free list at random
  always @(posedge clk) begin
    alloc_stall  <= ($urandom_range(99) < alloc_stall_percent);
    splice_ready <= ($urandom_range(99) >= splice_stall_percent);
    if (!hold_afull) begin
      desc_afull <= ($urandom_range(
          999
      ) < afull_percent * 10) ? !desc_afull : desc_afull && ($urandom_range(
          19
      ) != 0);
      adm_rel_afull <= ($urandom_range(
          999
      ) < afull_percent * 10) ? !adm_rel_afull : adm_rel_afull && ($urandom_range(
          19
      ) != 0);
      drop_afull <= ($urandom_range(
          999
      ) < afull_percent * 10) ? !drop_afull : drop_afull && ($urandom_range(
          19
      ) != 0);
    end
  end

  // Build a well-formed GTP-U frame
  function automatic void build_frame(recipe_t r, ref byte unsigned frame[$]);
    int ip_header = r.ipv6 ? 40 : 4 * r.ihl;
    int gtp_header = (r.ext || r.seq_flag || r.npdu) ? 12 : 8;
    int udp_length = 8 + gtp_header + r.payload;
    int ip_length = ip_header + udp_length;
    frame = {};
    for (int i = 0; i < 6; i++) frame.push_back(8'h02);
    for (int i = 0; i < 6; i++) frame.push_back(8'h10 + 8'(i));
    if (r.vlan) begin
      frame.push_back(8'h81);
      frame.push_back(8'h00);
      frame.push_back(8'h00);
      frame.push_back(8'h64);
    end
    if (r.ipv6) begin
      frame.push_back(8'h86);
      frame.push_back(8'hdd);
      frame.push_back(8'h60);
      frame.push_back(8'h00);
      frame.push_back(8'h00);
      frame.push_back(8'h00);
      frame.push_back(8'((ip_length - 40) >> 8));
      frame.push_back(8'(ip_length - 40));
      frame.push_back(8'd17);
      frame.push_back(8'd64);
      for (int i = 0; i < 32; i++) frame.push_back(8'($urandom));
    end else begin
      frame.push_back(8'h08);
      frame.push_back(8'h00);
      frame.push_back(8'h40 | 8'(r.ihl));
      frame.push_back(8'h00);
      frame.push_back(8'(ip_length >> 8));
      frame.push_back(8'(ip_length));
      frame.push_back(8'($urandom));
      frame.push_back(8'($urandom));
      frame.push_back(8'h40);
      frame.push_back(8'h00);
      frame.push_back(8'd64);
      frame.push_back(8'd17);
      frame.push_back(8'($urandom));
      frame.push_back(8'($urandom));
      for (int i = 0; i < 8; i++) frame.push_back(8'($urandom));
      for (int i = 20; i < 4 * r.ihl; i++) frame.push_back(8'h01);
    end
    frame.push_back(8'h08);
    frame.push_back(8'h68);
    frame.push_back(8'h08);
    frame.push_back(8'h68);
    frame.push_back(8'(udp_length >> 8));
    frame.push_back(8'(udp_length));
    frame.push_back(8'($urandom));
    frame.push_back(8'($urandom));
    frame.push_back(
        8'h30 | (r.ext ? 8'h04 : 8'h00) | (r.seq_flag ? 8'h02 : 8'h00) | (r.npdu ? 8'h01 : 8'h00));
    frame.push_back(8'hff);
    frame.push_back(8'((udp_length - 16) >> 8));
    frame.push_back(8'(udp_length - 16));
    for (int i = 0; i < 4; i++) frame.push_back(8'($urandom));
    if (gtp_header == 12) begin
      frame.push_back(r.seq[15:8]);
      frame.push_back(r.seq[7:0]);
      frame.push_back(8'($urandom));
      frame.push_back(8'h00);
    end
    for (int i = 0; i < r.payload; i++) frame.push_back(8'($urandom));
    while (frame.size() < r.pad_to) frame.push_back(8'h00);
  endfunction

  function automatic recipe_t default_recipe();
    recipe_t r;
    r.vlan = 1'b0;
    r.ipv6 = 1'b0;
    r.ihl = 5;
    r.payload = 100;
    r.ext = 1'b0;
    r.seq_flag = 1'b1;
    r.npdu = 1'b0;
    r.seq = 16'($urandom);
    r.pad_to = 0;
    return r;
  endfunction

  function automatic recipe_t random_recipe();
    recipe_t r = default_recipe();
    r.vlan = $urandom_range(1);
    r.ipv6 = ($urandom_range(3) == 0);
    r.ihl  = ($urandom_range(2) == 0) ? $urandom_range(15, 6) : 5;
    case ($urandom_range(
        5
    ))
      0: r.payload = $urandom_range(16);
      1: r.payload = $urandom_range(200);
      2: r.payload = $urandom_range(1500);
      3: r.payload = $urandom_range(9000);
      default: r.payload = $urandom_range(400);
    endcase
    r.ext = ($urandom_range(5) == 0);
    r.seq_flag = $urandom_range(1);
    r.npdu = ($urandom_range(5) == 0);
    r.pad_to = 60;
    return r;
  endfunction

  // Offsets of the headers in a recipe's frame
  function automatic int ip_offset(recipe_t r);
    return r.vlan ? 18 : 14;
  endfunction

  function automatic int udp_offset(recipe_t r);
    return ip_offset(r) + (r.ipv6 ? 40 : 4 * r.ihl);
  endfunction

  // Make a packet from frame bytes with a given tuser length and tkeep pattern
  function automatic packet_c make_packet(byte unsigned frame[$], int length, string label);
    packet_c p = new();
    int beats = (frame.size() + BEAT_BYTES - 1) / BEAT_BYTES;
    p.label = label;
    p.user.flow = TU_FLOW_W'($urandom_range(NUM_FLOWS - 1));
    p.user.slice = TU_SLICE_W'($urandom_range(NUM_SLICES - 1));
    p.user.cls = CLASS_W'($urandom);
    p.user.reorder_en = $urandom_range(1);
    p.user.ctx = TU_CTX_W'($urandom_range(NUM_CONTEXTS - 1));
    p.user.length = LEN_W'(length);
    p.policy = ADMIT_YES;
    p.data = new[beats * BEAT_BYTES];
    p.keep = new[beats];
    foreach (p.data[i]) p.data[i] = (i < frame.size()) ? frame[i] : 8'($urandom);
    for (int b = 0; b < beats; b++) begin
      int valid = frame.size() - b * BEAT_BYTES;
      p.keep[b] = (valid >= BEAT_BYTES) ? '1 : (KEEP_W'(1) << valid) - 1'b1;
    end
    return p;
  endfunction

  // Predict the drop reason and the first bad beat from the rules
  function automatic void predict(packet_c p);
    byte unsigned view[HEADER_VIEW];
    int length = p.user.length;
    int decision_beat = (p.beats() == 1) ? 0 : 1;
    int count = 0;
    bit early_bad = 1'b0;
    int l2, ip_end, udp_end, gtp_end, ihl, ip_header, frame_length, ip_payload;
    bit is_v4, is_v6, ip_bad, gtp_opt;
    int udp_port, udp_length, gtp_length;
    gk_drop_e reason = DROP_NONE;

    // Bytes the parser can see, with lanes outside tkeep read as zero
    for (int i = 0; i < HEADER_VIEW; i++) begin
      int b = i / BEAT_BYTES;
      view[i] = (b <= decision_beat && p.keep[b][i%BEAT_BYTES]) ? p.data[i] : 8'h00;
    end

    // Byte counts per beat
    p.bad_beat = -1;
    for (int b = 0; b < p.beats(); b++) begin
      bit last = (b == p.beats() - 1);
      bit [KEEP_W-1:0] k = p.keep[b];
      bit contiguous = (k != 0) && ((k & (k + 1'b1)) == 0);
      bit wrong;
      count += $countones(k);
      wrong = (last ? !contiguous : (k != '1)) || (count > length) || (last && count != length);
      if (b <= decision_beat) begin
        early_bad |= wrong;
      end else if (wrong && p.bad_beat < 0) begin
        p.bad_beat = b;
      end
    end

    l2 = ({view[12], view[13]} == 16'h8100) ? 18 : 14;
    is_v4 = {view[l2-2], view[l2-1]} == 16'h0800;
    is_v6 = {view[l2-2], view[l2-1]} == 16'h86dd;
    ihl = view[l2] & 8'h0f;
    ip_header = is_v6 ? 40 : 4 * ((ihl < 5) ? 5 : ihl);
    ip_end = l2 + ip_header;
    if (is_v6) begin
      ip_bad = (view[l2] >> 4) != 6 || view[l2+6] != 17;
      frame_length = l2 + 40 + {view[l2+4], view[l2+5]};
      ip_payload = {view[l2+4], view[l2+5]};
    end else begin
      ip_bad = (view[l2] >> 4) != 4 || ihl < 5 || view[l2+6][5] ||
          {view[l2+6][4:0], view[l2+7]} != 0 || view[l2+9] != 17;
      frame_length = l2 + {view[l2+2], view[l2+3]};
      ip_payload = {view[l2+2], view[l2+3]} - 4 * ihl;
    end
    udp_end = ip_end + 8;
    if (udp_end + 12 <= HEADER_VIEW) begin
      udp_port = {view[ip_end+2], view[ip_end+3]};
      udp_length = {view[ip_end+4], view[ip_end+5]};
      gtp_opt = (view[udp_end] & 8'h07) != 0;
      gtp_length = {view[udp_end+2], view[udp_end+3]};
      p.has_seq = view[udp_end][1];
      p.seq = {view[udp_end+8], view[udp_end+9]};
    end
    gtp_end = udp_end + (gtp_opt ? 12 : 8);

    if (p.user.flow >= NUM_FLOWS || p.user.slice >= NUM_SLICES ||
        (p.user.reorder_en && p.user.ctx >= NUM_CONTEXTS)) begin
      reason = DROP_TUSER;
    end else if (length < 50 || length > 9216 || length < l2) begin
      reason = DROP_LENGTH;
    end else if (!is_v4 && !is_v6) begin
      reason = DROP_ETH;
    end else if (length < ip_end) begin
      reason = DROP_LENGTH;
    end else if (ip_bad) begin
      reason = DROP_IP;
    end else if (length < udp_end) begin
      reason = DROP_LENGTH;
    end else if (udp_port != 2152) begin
      reason = DROP_UDP;
    end else if (length < gtp_end) begin
      reason = DROP_LENGTH;
    end else if ((view[udp_end] >> 5) != 1 || !view[udp_end][4] || view[udp_end+1] != 255) begin
      reason = DROP_GTP;
    end else if (!(length == frame_length || (frame_length < 60 && length == 60)) ||
                 (udp_length != (ip_payload & 16'hffff)) || (gtp_length + 16 != udp_length) ||
                 early_bad) begin
      reason = DROP_LENGTH;
    end
    p.pre_reason = reason;
  endfunction

  // Drive one packet, honoring the handshake
  bit abort_drive = 1'b0;
  int unsigned next_id = 0;

  task automatic drive_packet(packet_c p);
    int b = 0;
    bit presented = 1'b0;
    p.id = next_id++;
    predict(p);
    p.single = (p.beats() == 1);
    while (b < p.beats() && !abort_drive) begin
      if (presented || b != 0 || $urandom_range(99) >= gap_percent) begin
        presented = 1'b1;
        s_tvalid <= 1'b1;
        for (int j = 0; j < BEAT_BYTES; j++) s_tdata[8*j+:8] <= p.data[b*BEAT_BYTES+j];
        s_tkeep <= p.keep[b];
        s_tlast <= (b == p.beats() - 1);
        s_tuser <= p.user;
      end else begin
        s_tvalid <= 1'b0;
      end
      @(posedge clk);
      if (!rst_n) begin
        break;
      end
      if (s_tvalid && s_tready) begin
        if (b == ((p.beats() == 1) ? 0 : 1)) begin
          p.decision_cycle = cycle;
          if (p.pre_reason == DROP_NONE) begin
            request_expect.push_back(p);
          end else begin
            expect_drop(p, p.pre_reason, cycle + FATE_DROP_LATENCY + (p.single ? 1 : 0));
          end
        end
        if (b == p.beats() - 1) begin
          p.tlast_cycle = cycle;
        end
        b++;
        presented = 1'b0;
        if (b < p.beats() && $urandom_range(99) < gap_percent) begin
          s_tvalid <= 1'b0;
          @(posedge clk);
        end
      end
    end
    s_tvalid <= 1'b0;
  endtask

  task automatic send_all(packet_c packets[$]);
    foreach (packets[i]) begin
      drive_packet(packets[i]);
      if (abort_drive) break;
    end
  endtask

  // Wait until every expected outcome has been seen
  task automatic drain(string phase);
    int unsigned waited = 0;
    while ((request_expect.size() != 0 || finish_expect.size() != 0 || splice_expect.size() != 0 ||
            drop_expect.size() != 0 || answers.size() != 0) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 20000, $sformatf("%s drained", phase));
    repeat (40) @(posedge clk);
    check(rows_written == rows_expected, $sformatf(
          "%s wrote %0d rows, expected %0d", phase, rows_written, rows_expected));
    $display("[%0d] %s done: %0d passed, %0d failed so far", cycle, phase, passed, failed);
  endtask

  // Reset and wait for the initialization sweep
  task automatic do_reset(int unsigned cycles);
    rst_n <= 1'b0;
    s_tvalid <= 1'b0;
    adm_rsp_valid <= 1'b0;
    init_done <= 1'b0;
    repeat (cycles) @(posedge clk);
    request_expect = {};
    finish_expect = {};
    splice_expect = {};
    drop_expect = {};
    answers = {};
    rows_written = 0;
    rows_expected = 0;
    fill_free_list();
    rst_n <= 1'b1;
    repeat ($urandom_range(
        30, 5
    )) begin
      @(posedge clk);
      check(!s_tready, "tready low before init done");
    end
    init_done <= 1'b1;
  endtask

  // Build good and mutated frames
  function automatic packet_c good(recipe_t r, string label);
    byte unsigned frame[$];
    build_frame(r, frame);
    return make_packet(frame, frame.size(), label);
  endfunction

  function automatic packet_c mutated(recipe_t r, int offset, byte unsigned value, string label);
    byte unsigned frame[$];
    build_frame(r, frame);
    frame[offset] = value;
    return make_packet(frame, frame.size(), label);
  endfunction

  task automatic directed_reasons();
    packet_c list[$];
    packet_c p;
    recipe_t r = default_recipe();
    recipe_t r6 = default_recipe();
    byte unsigned frame[$];
    r6.ipv6 = 1'b1;

    list.push_back(good(r, "good ipv4"));
    list.push_back(mutated(r, 12, 8'h88, "ethertype"));
    list.push_back(mutated(r, 14, 8'h55, "ip version"));
    list.push_back(mutated(r, 14, 8'h44, "ihl 4"));
    list.push_back(mutated(r, 20, 8'h20, "more fragments"));
    list.push_back(mutated(r, 21, 8'h08, "fragment offset"));
    list.push_back(mutated(r, 23, 8'd6, "protocol"));
    list.push_back(mutated(r6, 20, 8'd0, "ipv6 next header"));
    list.push_back(mutated(r6, 14, 8'h40, "ipv6 version"));
    list.push_back(mutated(r, 36, 8'h09, "udp port"));
    list.push_back(mutated(r, 42, 8'h50, "gtp version"));
    list.push_back(mutated(r, 42, 8'h22, "gtp pt zero"));
    list.push_back(mutated(r, 43, 8'h01, "gtp message"));
    list.push_back(mutated(r, 16, 8'h05, "ip total length"));
    list.push_back(mutated(r, 38, 8'h07, "udp length"));
    list.push_back(mutated(r, 44, 8'h07, "gtp length"));
    list.push_back(mutated(r6, 18, 8'h07, "ipv6 payload length"));

    p = good(r, "flow range");
    p.user.flow = TU_FLOW_W'(NUM_FLOWS % (1 << TU_FLOW_W));
    if (NUM_FLOWS < (1 << TU_FLOW_W)) list.push_back(p);
    p = good(r, "slice range");
    p.user.slice = TU_SLICE_W'(NUM_SLICES % (1 << TU_SLICE_W));
    if (NUM_SLICES < (1 << TU_SLICE_W)) list.push_back(p);
    p = good(r, "context range");
    p.user.reorder_en = 1'b1;
    p.user.ctx = TU_CTX_W'(NUM_CONTEXTS % (1 << TU_CTX_W));
    if (NUM_CONTEXTS < (1 << TU_CTX_W)) list.push_back(p);
    p = good(r, "context ignored");
    p.user.reorder_en = 1'b0;
    p.user.ctx = '1;
    list.push_back(p);

    build_frame(r, frame);
    list.push_back(make_packet(frame, 49, "length 49"));
    list.push_back(make_packet(frame, 9217, "length 9217"));
    list.push_back(make_packet(frame, frame.size() - 1, "tuser length short"));
    list.push_back(make_packet(frame, frame.size() + 1, "tuser length long"));
    send_all(list);
    drain("drop reasons");
  endtask

  task automatic directed_precedence();
    packet_c list[$];
    packet_c p;
    recipe_t r = default_recipe();
    recipe_t small_r = default_recipe();
    byte unsigned frame[$];

    // TUSER ahead of LENGTH
    build_frame(r, frame);
    p = make_packet(frame, 20, "tuser before length");
    p.user.slice = '1;
    if (NUM_SLICES < (1 << TU_SLICE_W)) list.push_back(p);

    // Length range ahead of the walk
    frame[12] = 8'h99;
    list.push_back(make_packet(frame, 40, "length before eth"));

    // Ethernet ahead of IP
    build_frame(r, frame);
    frame[12] = 8'h99;
    frame[14] = 8'h00;
    list.push_back(make_packet(frame, frame.size(), "eth before ip"));

    // Short IP header ahead of its fields
    r.ihl = 15;
    r.payload = 0;
    r.seq_flag = 1'b0;
    build_frame(r, frame);
    frame[14] = 8'h3f;
    list.push_back(make_packet(frame, 60, "ip extent before ip fields"));

    // IP ahead of UDP
    r = default_recipe();
    build_frame(r, frame);
    frame[23] = 8'd6;
    frame[36] = 8'h00;
    list.push_back(make_packet(frame, frame.size(), "ip before udp"));

    // UDP ahead of GTP
    build_frame(r, frame);
    frame[36] = 8'h00;
    frame[42] = 8'h00;
    list.push_back(make_packet(frame, frame.size(), "udp before gtp"));

    // GTP extent ahead of GTP fields
    small_r.payload  = 0;
    small_r.seq_flag = 1'b1;
    build_frame(small_r, frame);
    frame[43] = 8'h00;
    list.push_back(make_packet(frame, 50, "gtp extent before gtp fields"));

    // GTP fields ahead of length consistency
    build_frame(r, frame);
    frame[43] = 8'h00;
    frame[16] = 8'h77;
    list.push_back(make_packet(frame, frame.size(), "gtp before lengths"));

    // Length consistency ahead of tkeep
    build_frame(r, frame);
    frame[16] = 8'h77;
    p = make_packet(frame, frame.size(), "lengths before tkeep");
    p.keep[0][5] = 1'b0;
    list.push_back(p);

    // tkeep faults seen by the decision
    build_frame(r, frame);
    p = make_packet(frame, frame.size(), "tkeep hole in first beat");
    p.keep[0][63] = 1'b0;
    list.push_back(p);
    small_r.payload = 2;
    small_r.pad_to  = 60;
    build_frame(small_r, frame);
    p = make_packet(frame, frame.size(), "single beat keep gap");
    p.keep[0][55] = 1'b0;
    list.push_back(p);
    p = make_packet(frame, frame.size(), "single beat keep zero");
    p.keep[0] = '0;
    list.push_back(p);
    send_all(list);
    drain("precedence");
  endtask

  task automatic directed_admission();
    packet_c list[$];
    packet_c p;
    recipe_t r = default_recipe();
    byte unsigned frame[$];
    p = good(r, "flow cap");
    p.policy = ADMIT_FLOW_CAP;
    list.push_back(p);
    p = good(r, "buffer");
    p.policy = ADMIT_BUFFER;
    list.push_back(p);

    // Refused packets report the refusal even when they later overrun
    r.payload = 200 - 54;
    build_frame(r, frame);
    repeat (300) frame.push_back(8'hee);
    p = make_packet(frame, 200, "refused overrun");
    p.policy = ADMIT_BUFFER;
    list.push_back(p);
    send_all(list);
    drain("admission");
  endtask

  task automatic directed_late_length();
    packet_c list[$];
    packet_c p;
    recipe_t r = default_recipe();
    byte unsigned frame[$];

    // Overrun of a one-cell admission by a 9216-byte frame
    r.payload = 200 - 54;
    build_frame(r, frame);
    repeat (9016) frame.push_back(8'hee);
    p = make_packet(frame, 200, "overrun 200 of 9216");
    list.push_back(p);

    // Overrun inside the last beat
    r.payload = 300 - 54;
    build_frame(r, frame);
    repeat (5) frame.push_back(8'hee);
    p = make_packet(frame, 300, "overrun by 5 bytes");
    list.push_back(p);

    // Short at tlast
    r.payload = 600;
    build_frame(r, frame);
    repeat (100) void'(frame.pop_back());
    p = make_packet(frame, frame.size() + 100, "short at tlast");
    list.push_back(p);

    // tkeep faults after the decision
    build_frame(r, frame);
    p = make_packet(frame, frame.size(), "tkeep hole mid packet");
    p.keep[4][9] = 1'b0;
    list.push_back(p);
    p = make_packet(frame, frame.size(), "tkeep last gap");
    p.keep[p.beats()-1][0] = 1'b0;
    list.push_back(p);
    p = make_packet(frame, frame.size(), "tkeep last zero");
    p.keep[p.beats()-1] = '0;
    list.push_back(p);
    p = make_packet(frame, frame.size(), "tkeep third beat");
    p.keep[2][63] = 1'b0;
    list.push_back(p);
    send_all(list);
    drain("length after decision");
  endtask

  task automatic directed_shapes();
    packet_c list[$];
    recipe_t r;
    int sizes[] = '{0, 1, 13, 14, 15, 40, 78, 100, 141, 142, 206, 1400, 9216 - 54};
    for (int v = 0; v < 2; v++) begin
      for (int six = 0; six < 2; six++) begin
        for (int s = 0; s < 2; s++) begin
          foreach (sizes[i]) begin
            r = default_recipe();
            r.vlan = v;
            r.ipv6 = six;
            r.seq_flag = s;
            r.payload = sizes[i] - (v ? 4 : 0) - (six ? 20 : 0) - (s ? 4 : 0);
            if (r.payload < 0) r.payload = 0;
            r.pad_to = 60;
            list.push_back(
                good(
                r, $sformatf("shape vlan %0d ipv6 %0d seq %0d payload %0d", v, six, s, r.payload)));
          end
        end
      end
    end
    r = default_recipe();
    r.seq_flag = 1'b0;
    r.ext = 1'b1;
    list.push_back(good(r, "extension flag only"));
    r.ext  = 1'b0;
    r.npdu = 1'b1;
    list.push_back(good(r, "npdu flag only"));
    for (int ihl = 5; ihl < 16; ihl++) begin
      r = default_recipe();
      r.ihl = ihl;
      r.vlan = ihl[0];
      list.push_back(good(r, $sformatf("ihl %0d", ihl)));
    end
    r = default_recipe();
    r.payload = 2;
    r.seq_flag = 1'b0;
    r.pad_to = 60;
    list.push_back(good(r, "padded to 60"));
    r.pad_to = 64;
    list.push_back(good(r, "padded to 64"));
    r.payload  = 9216 - 14 - 20 - 8 - 12;
    r.seq_flag = 1'b1;
    list.push_back(good(r, "9216 bytes"));
    send_all(list);
    drain("frame shapes");
  endtask

  task automatic back_to_back();
    packet_c list[$];
    recipe_t r = default_recipe();
    r.pad_to = 60;
    for (int i = 0; i < 200; i++) begin
      r.payload  = (i % 3 == 0) ? 2 : (i % 3 == 1) ? 20 : 90;
      r.seq_flag = i[0];
      list.push_back(good(r, $sformatf("back to back %0d", i)));
    end
    gap_percent = 0;
    send_all(list);
    drain("back to back");
  endtask

  // Make a random frame with an occasional fault
  function automatic packet_c random_packet(int index);
    recipe_t r = random_recipe();
    byte unsigned frame[$];
    packet_c p;
    int length;
    build_frame(r, frame);
    length = frame.size();
    case ($urandom_range(
        19
    ))
      0: frame[ip_offset(r)-2] = 8'h11;
      1: frame[ip_offset(r)] = 8'h75;
      2: frame[udp_offset(r)+3] = 8'h00;
      3: frame[udp_offset(r)+9] = 8'h01;
      4: length = length + $urandom_range(300) - 150;
      6: repeat ($urandom_range(400, 1)) frame.push_back(8'($urandom));
      7: if (frame.size() > 200) repeat ($urandom_range(100, 1)) void'(frame.pop_back());
      5: frame[udp_offset(r)+5] = frame[udp_offset(r)+5] ^ 8'h04;
      default: ;
    endcase
    if (length < 1) length = 1;
    p = make_packet(frame, length, $sformatf("random %0d", index));
    case ($urandom_range(
        39
    ))
      0: p.keep[$urandom_range(p.beats()-1)][$urandom_range(63)] = 1'b0;
      1: p.user.flow = '1;
      2: p.user.ctx = '1;
      default: ;
    endcase
    p.policy = ADMIT_RANDOM;
    return p;
  endfunction

  task automatic random_traffic(int count, string phase);
    packet_c list[$];
    for (int i = 0; i < count; i++) begin
      list.push_back(random_packet(i));
      if (list.size() == 50) begin
        send_all(list);
        list = {};
        $display("[%0d] %s: %0d of %0d packets sent", cycle, phase, i + 1, count);
      end
    end
    send_all(list);
    drain(phase);
  endtask

  // Hold each almost-full input for a long window to count what still comes out
  task automatic afull_windows_test();
    packet_c list[$];
    packet_c p;
    recipe_t r;
    byte unsigned frame[$];
    for (int round = 0; round < 3; round++) begin
      list = {};
      for (int i = 0; i < 80; i++) begin
        r = default_recipe();
        r.pad_to = 60;
        if (round == 1) begin
          // Three-beat frames that end short, so each one is released after admission
          r.payload = 150 - 54;
          build_frame(r, frame);
          repeat (10) void'(frame.pop_back());
          p = make_packet(frame, 150, $sformatf("afull release %0d", i));
        end else begin
          r.payload = (i % 2 == 0) ? 2 : 30;
          build_frame(r, frame);
          p = make_packet(frame, frame.size(), $sformatf("afull round %0d packet %0d", round, i));
          if (round == 2) p.policy = (i % 2 == 0) ? ADMIT_BUFFER : ADMIT_FLOW_CAP;
        end
        list.push_back(p);
      end
      fork
        send_all(list);
        begin
          repeat (50 + 7 * round) @(posedge clk);
          hold_afull = 1'b1;
          desc_afull <= (round == 0);
          adm_rel_afull <= (round == 1);
          drop_afull <= (round == 2);
          repeat (60) @(posedge clk);
          desc_afull <= 1'b0;
          adm_rel_afull <= 1'b0;
          drop_afull <= 1'b0;
          hold_afull = 1'b0;
        end
      join
      drain($sformatf("almost-full window %0d", round));
    end
  endtask

  // Pause admission now and then, as a configuration commit does
  task automatic admission_pauses();
    strict_timing = 1'b0;
    fork
      random_traffic(400, "random with admission pauses");
      begin
        for (int i = 0; i < 200; i++) begin
          repeat ($urandom_range(150, 20)) @(posedge clk);
          adm_req_ready <= 1'b0;
          repeat ($urandom_range(12, 1)) @(posedge clk);
          adm_req_ready <= 1'b1;
        end
      end
    join_any
    disable fork;
    adm_req_ready <= 1'b1;
    drain("admission pauses");
    strict_timing = 1'b1;
  endtask

  // Pause admission for four cycles at a time, as commits a few cycles apart do
  task automatic commit_pauses();
    strict_timing = 1'b0;
    fork
      random_traffic(600, "random with commit pauses");
      begin
        forever begin
          repeat ($urandom_range(40, 1)) @(posedge clk);
          adm_req_ready <= 1'b0;
          repeat (4) @(posedge clk);
          adm_req_ready <= 1'b1;
        end
      end
    join_any
    disable fork;
    adm_req_ready <= 1'b1;
    drain("commit pauses");
    strict_timing = 1'b1;
  endtask

  // Stress the write lag with odd-beat frames and a slow free list
  task automatic write_lag_stress();
    packet_c list[$];
    recipe_t r = default_recipe();
    r.pad_to = 60;
    alloc_stall_percent = 40;
    for (int i = 0; i < 300; i++) begin
      if (i < 100) begin
        r.payload = ((i % 50) < 25) ? 100 : 2;
      end else if (i < 200) begin
        r.payload = (i % 2 == 0) ? 100 : 2;
      end else begin
        r.payload = (i % 4 == 0) ? 150 : (i % 4 == 1) ? 2 : (i % 4 == 2) ? 280 : 20;
      end
      list.push_back(good(r, $sformatf("write lag %0d", i)));
    end
    send_all(list);
    drain("write lag stress");
    alloc_stall_percent = 0;
  endtask

  task automatic reset_mid_packet();
    packet_c list[$];
    recipe_t r = default_recipe();
    r.payload = 3000;
    for (int i = 0; i < 4; i++) list.push_back(good(r, $sformatf("before reset %0d", i)));
    fork
      send_all(list);
      begin
        repeat (150) @(posedge clk);
        abort_drive = 1'b1;
        do_reset(3);
      end
    join
    abort_drive = 1'b0;
    check(!s_tready || init_done, "tready after reset");
    list = {};
    for (int i = 0; i < 20; i++) list.push_back(good(r, $sformatf("after reset %0d", i)));
    send_all(list);
    drain("reset in mid-packet");
  endtask

  // Hold admission off for longer than the outcome window
  task automatic long_admission_pauses();
    bit traffic_done = 1'b0;
    strict_timing = 1'b0;
    fork
      begin
        random_traffic(300, "random with long admission pauses");
        traffic_done = 1'b1;
      end
      begin
        while (!traffic_done) begin
          repeat ($urandom_range(200, 40)) @(posedge clk);
          adm_req_ready <= 1'b0;
          repeat ($urandom_range(90, 30)) @(posedge clk);
          adm_req_ready <= 1'b1;
        end
      end
    join
    adm_req_ready <= 1'b1;
    drain("long admission pauses");
    strict_timing = 1'b1;
  endtask

  initial begin
    s_tvalid = 1'b0;
    s_tdata = '0;
    s_tkeep = '0;
    s_tlast = 1'b0;
    s_tuser = '0;
    init_done = 1'b0;
    adm_req_ready = 1'b1;
    adm_rsp_valid = 1'b0;
    adm_rsp = '0;
    desc_afull = 1'b0;
    adm_rel_afull = 1'b0;
    drop_afull = 1'b0;
    splice_ready = 1'b1;
    $display("ingress unit test: slices %0d flows %0d contexts %0d cells %0d", NUM_SLICES,
             NUM_FLOWS, NUM_CONTEXTS, NUM_CELLS);
    do_reset(5);
    directed_reasons();
    directed_precedence();
    directed_admission();
    directed_late_length();
    directed_shapes();
    back_to_back();
    afull_windows_test();

    gap_percent = 20;
    afull_percent = 2;
    alloc_stall_percent = 20;
    splice_stall_percent = 30;
    random_traffic(1500, "random with backpressure");

    gap_percent = 0;
    afull_percent = 0;
    alloc_stall_percent = 0;
    splice_stall_percent = 0;
    random_traffic(1000, "random at full rate");
    write_lag_stress();
    admission_pauses();
    commit_pauses();

    reset_mid_packet();
    long_admission_pauses();

    check(desc_after_max <= AFTER_AFULL_LIMIT, $sformatf(
          "descriptors after desc_afull %0d", desc_after_max));
    check(rel_after_max <= AFTER_AFULL_LIMIT, $sformatf(
          "releases after adm_rel_afull %0d", rel_after_max));
    check(drop_after_max <= AFTER_DROP_AFULL_LIMIT, $sformatf(
          "drops after drop_afull %0d", drop_after_max));
    $display(
        "most transfers after an almost-full input rose: %0d descriptors, %0d releases, %0d drops",
        desc_after_max, rel_after_max, drop_after_max);
    for (gk_drop_e reason = DROP_ETH; reason <= DROP_BUFFER; reason = reason.next()) begin
      // A full-size build has no out-of-range tuser index to drop
      if (reason != DROP_TUSER || NUM_FLOWS < (1 << TU_FLOW_W) || NUM_SLICES < (1 << TU_SLICE_W) ||
          NUM_CONTEXTS < (1 << TU_CTX_W)) begin
        check(reason_seen[reason] != 0, $sformatf("drop reason %s seen", reason.name()));
      end
      $display("drop reason %-12s %0d events", reason.name(), reason_seen[reason]);
    end
    $display("smallest gap from a row write to its descriptor: %0d cycles", min_write_slack);
    $display("outcomes held by a late slot: %0d", slot_bound);
    check(slot_bound != 0, "an outcome held by a late slot");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
