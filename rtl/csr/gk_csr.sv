// Registers, counters and interrupts
module gk_csr
  import gk_pkg::*;
  import gk_csr_pkg::*;
(
    input  logic                                clk_i,
    // Assertions use rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                psel_i,
    input  logic                                penable_i,
    input  logic                                pwrite_i,
    input  logic           [    APB_ADDR_W-1:0] paddr_i,
    input  logic           [    APB_DATA_W-1:0] pwdata_i,
    input  logic           [               3:0] pstrb_i,
    input  logic           [               2:0] pprot_i,
    output logic           [    APB_DATA_W-1:0] prdata_o,
    output logic                                pready_o,
    output logic                                pslverr_o,
    output logic                                irq_o,
    output gk_slice_cfg_t  [    NUM_SLICES-1:0] slice_cfg_o,
    output gk_global_cfg_t                      global_cfg_o,
    output logic                                commit_o,
    input  logic           [NUM_INIT_UNITS-1:0] unit_init_done_i,
    output logic                                init_done_o,
    input  logic                                commit_busy_i,
    input  logic           [              31:0] commit_decisions_i,
    input  logic                                ing_drop_valid_i,
    input  gk_drop_t                            ing_drop_i,
    input  logic                                ro_drop_valid_i,
    input  gk_drop_t                            ro_drop_i,
    output logic                                drop_afull_o,
    input  logic                                tx_valid_i,
    input  gk_tx_t                              tx_i,
    input  logic                                timeout_skip_i,
    input  logic                                credit_overflow_i,
    input  logic           [    CELL_CNT_W-1:0] free_cells_i,
    output logic                                cap_req_valid_o,
    input  logic                                cap_req_ready_i,
    output logic                                cap_req_write_o,
    output logic           [        FLOW_W-1:0] cap_req_flow_o,
    output logic           [    CELL_CNT_W-1:0] cap_req_value_o,
    input  logic                                cap_rsp_valid_i,
    input  logic           [    CELL_CNT_W-1:0] cap_rsp_value_i
);

  `include "gk_assert.svh"

  localparam int unsigned HALF_W = COUNTER_W / 2;
  localparam int unsigned DROP_DEPTH = NUM_SLICES * NUM_DROP_REASONS;
  localparam int unsigned DROP_FIFO_DEPTH = 64;
  localparam int unsigned DROP_AFULL_LEVEL = 24;
  localparam logic [APB_ADDR_W-1:0] SLICE_END = APB_ADDR_W'(32'(SLICE_BASE) + NUM_SLICES * 128);
  localparam logic [APB_ADDR_W-1:0] TX_END = APB_ADDR_W'(32'(TX_BASE) + NUM_SLICES * 16);
  localparam logic [APB_ADDR_W-1:0] DROP_END = APB_ADDR_W'(32'(DROP_BASE) + NUM_SLICES * 128);

  `GK_ASSERT_STATIC(SliceBlocksFit, 32'(SLICE_BASE) + NUM_SLICES * 128 <= 32'(TX_BASE))
  `GK_ASSERT_STATIC(QuantumFits, MIN_QUANTUM < (1 << QUANTUM_W))

  // Control and status registers
  logic [31:0] scratch_q;
  logic [INT_W-1:0] int_status_q, int_enable_q;
  logic           [          31:0] credit_overflows_q;
  logic                            credit_overflow_q;
  logic           [          31:0] credit_overflows_now;
  logic                            irq_q;
  logic                            init_done_q;
  logic                            commit_busy;
  logic                            commit_done;

  // Global shadow settings, read back over APB
  gk_global_cfg_t                  global_shadow;

  // Indirect cap window
  logic           [    FLOW_W-1:0] cap_index_q;
  logic           [CELL_CNT_W-1:0] cap_value_q;
  logic                            cap_busy_q;
  logic                            cap_valid_q;
  logic                            cap_write_q;

  // APB transfer state, captured in the setup cycle
  logic                            access_q;
  gk_csr_sel_e                     sel_q;
  logic           [   SLICE_W-1:0] slice_q;
  logic           [           4:0] reg_q;
  logic                            write_q;
  logic                            error_q;
  logic           [          31:0] merged_q;
  logic           [     INT_W-1:0] clear_q;
  logic           [          31:0] rdata_q;
  logic           [          31:0] capture_high_q;
  logic           [DROP_IDX_W-1:0] counter_addr_q;
  logic                            counter_lane_q;
  logic                            counter_issued_q;
  logic                            counter_done_q;

  // Decode the address
  gk_csr_sel_e                     dec_sel;
  logic           [   SLICE_W-1:0] dec_slice;
  logic           [           4:0] dec_reg;
  logic           [DROP_IDX_W-1:0] dec_counter_addr;
  logic                            dec_counter_lane;
  logic [APB_ADDR_W-1:0] slice_offset, tx_offset, drop_offset;
  logic       unused_offset;
  logic [3:0] dec_reason;

  assign slice_offset = paddr_i - SLICE_BASE;
  assign tx_offset = paddr_i - TX_BASE;
  assign drop_offset = paddr_i - DROP_BASE;
  assign dec_reason = drop_offset[6:3];

  // Only the low offset bits matter once the range is known
  assign unused_offset = ^{slice_offset[APB_ADDR_W-1:SLICE_STRIDE_W+SLICE_W], slice_offset[1:0],
                           tx_offset[APB_ADDR_W-1:4+SLICE_W], tx_offset[1:0],
                           drop_offset[APB_ADDR_W-1:SLICE_STRIDE_W+SLICE_W], drop_offset[1:0]};

  always_comb begin
    dec_sel          = SEL_UNMAPPED;
    dec_slice        = '0;
    dec_reg          = slice_offset[6:2];
    dec_counter_addr = '0;
    dec_counter_lane = 1'b0;
    if ((paddr_i >= SLICE_BASE) && (paddr_i < SLICE_END)) begin
      dec_slice = slice_offset[SLICE_STRIDE_W+:SLICE_W];
      if (slice_reg_mapped(dec_reg)) begin
        dec_sel = SEL_SLICE;
      end
    end else if ((paddr_i >= TX_BASE) && (paddr_i < TX_END)) begin
      dec_counter_addr = DROP_IDX_W'(tx_offset[4+:SLICE_W]);
      dec_counter_lane = tx_offset[3];
      dec_sel          = tx_offset[2] ? SEL_COUNTER_HIGH : SEL_TX_LOW;
    end else if (paddr_i[APB_ADDR_W-1:3] == ADDR_TUSER_DROPS[APB_ADDR_W-1:3]) begin
      dec_counter_addr = {SLICE_W'(0), 4'(DROP_TUSER)};
      dec_sel          = paddr_i[2] ? SEL_COUNTER_HIGH : SEL_DROP_LOW;
    end else if ((paddr_i >= DROP_BASE) && (paddr_i < DROP_END)) begin
      dec_counter_addr = {drop_offset[SLICE_STRIDE_W+:SLICE_W], dec_reason};
      if ((dec_reason != 4'(DROP_NONE)) && (dec_reason != 4'(DROP_TUSER)) &&
          (dec_reason <= 4'(DROP_LATE))) begin
        dec_sel = drop_offset[2] ? SEL_COUNTER_HIGH : SEL_DROP_LOW;
      end
    end else begin
      case ({
        paddr_i[APB_ADDR_W-1:2], 2'b00
      })
        ADDR_ID, ADDR_VERSION, ADDR_BUILD0, ADDR_BUILD1, ADDR_STATUS, ADDR_CREDIT_OVERFLOWS,
        ADDR_FREE_CELLS, ADDR_COMMIT_DECISIONS:
        dec_sel = SEL_READ_ONLY;
        ADDR_COMMIT: dec_sel = SEL_COMMIT;
        ADDR_SCRATCH: dec_sel = SEL_SCRATCH;
        ADDR_INT_STATUS: dec_sel = SEL_INT_STATUS;
        ADDR_INT_ENABLE: dec_sel = SEL_INT_ENABLE;
        ADDR_FLOW_QUANTUM: dec_sel = SEL_FLOW_QUANTUM;
        ADDR_TICK_FACTOR: dec_sel = SEL_TICK_FACTOR;
        ADDR_TIMEOUT_TICKS: dec_sel = SEL_TIMEOUT_TICKS;
        ADDR_CAP_INDEX: dec_sel = SEL_CAP_INDEX;
        ADDR_CAP_VALUE: dec_sel = SEL_CAP_VALUE;
        ADDR_CAP_CMD: dec_sel = SEL_CAP_CMD;
        default: dec_sel = SEL_UNMAPPED;
      endcase
    end
  end

  // Read the addressed register
  logic [31:0] status_value;
  logic [31:0] read_value;

  assign status_value = {28'd0, drop_afull_o, cap_busy_q, commit_busy, init_done_q};

  always_comb begin
    read_value = '0;
    case (dec_sel)
      SEL_READ_ONLY: begin
        case ({
          paddr_i[APB_ADDR_W-1:2], 2'b00
        })
          ADDR_ID: read_value = ID_VALUE;
          ADDR_VERSION: read_value = VERSION_VALUE;
          ADDR_BUILD0: read_value = {16'(NUM_FLOWS), 16'(NUM_SLICES)};
          ADDR_BUILD1: read_value = {16'(NUM_CELLS), 16'(NUM_CONTEXTS)};
          ADDR_STATUS: read_value = status_value;
          ADDR_FREE_CELLS: read_value = 32'(free_cells_i);
          ADDR_COMMIT_DECISIONS: read_value = commit_decisions_i;
          default: read_value = credit_overflows_now;
        endcase
      end
      SEL_SCRATCH: read_value = scratch_q;
      SEL_INT_STATUS: read_value = 32'(int_status_q);
      SEL_INT_ENABLE: read_value = 32'(int_enable_q);
      SEL_FLOW_QUANTUM: read_value = 32'(global_shadow.flow_quantum);
      SEL_TICK_FACTOR: read_value = 32'(global_shadow.tick_factor);
      SEL_TIMEOUT_TICKS: read_value = 32'(global_shadow.timeout_ticks);
      SEL_CAP_INDEX: read_value = 32'(cap_index_q);
      SEL_CAP_VALUE: read_value = 32'(cap_value_q);
      SEL_CAP_CMD: read_value = 32'(cap_busy_q);
      SEL_COUNTER_HIGH: read_value = capture_high_q;
      default: read_value = '0;
    endcase
  end

  // Merge the strobed bytes and check the value
  logic [31:0] byte_mask;
  logic [31:0] merged;
  logic        refused;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{pstrb_i[b]}};
    end
  end

  assign merged = (read_value & ~byte_mask) | (pwdata_i & byte_mask);

  always_comb begin
    refused = 1'b0;
    case (dec_sel)
      SEL_UNMAPPED: refused = 1'b1;
      SEL_READ_ONLY, SEL_TX_LOW, SEL_DROP_LOW, SEL_COUNTER_HIGH: refused = pwrite_i;
      SEL_COMMIT: refused = pwrite_i && merged[0] && commit_busy;
      SEL_FLOW_QUANTUM: refused = pwrite_i && (merged[QUANTUM_W-1:0] < QUANTUM_W'(MIN_QUANTUM));
      SEL_TICK_FACTOR: refused = pwrite_i && (merged[TICK_FACTOR_W-1:0] == '0);
      SEL_TIMEOUT_TICKS: refused = pwrite_i && (merged[TIMEOUT_W-1:0] == '0);
      SEL_CAP_INDEX: refused = pwrite_i && (cap_busy_q || (merged[15:0] >= 16'(NUM_FLOWS)));
      SEL_CAP_VALUE: refused = pwrite_i && (cap_busy_q || (merged[15:0] > 16'(NUM_CELLS)));
      SEL_CAP_CMD: refused = pwrite_i && (cap_busy_q || (merged[1:0] == 2'd3));
      default: refused = 1'b0;
    endcase
  end

  // Track the transfer
  logic slice_refused;
  logic capture;
  logic access;
  logic counter_read;
  logic ready;
  logic complete;
  logic error;
  logic apply;

  assign capture      = psel_i && !access_q;
  assign access       = access_q && psel_i && penable_i;
  assign counter_read = ((sel_q == SEL_TX_LOW) || (sel_q == SEL_DROP_LOW)) && !write_q && !error_q;
  assign ready        = !counter_read || counter_done_q;
  assign complete     = access && ready;
  assign error        = error_q || slice_refused;
  assign apply        = complete && write_q && !error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q       <= 1'b0;
      sel_q          <= SEL_UNMAPPED;
      slice_q        <= '0;
      reg_q          <= '0;
      write_q        <= 1'b0;
      error_q        <= 1'b0;
      merged_q       <= '0;
      clear_q        <= '0;
      counter_addr_q <= '0;
      counter_lane_q <= 1'b0;
    end else if (capture) begin
      access_q       <= 1'b1;
      sel_q          <= dec_sel;
      slice_q        <= dec_slice;
      reg_q          <= dec_reg;
      write_q        <= pwrite_i;
      error_q        <= refused;
      merged_q       <= merged;
      clear_q        <= pwdata_i[INT_W-1:0] & byte_mask[INT_W-1:0];
      counter_addr_q <= dec_counter_addr;
      counter_lane_q <= dec_counter_lane;
    end else if (complete || !psel_i) begin
      access_q <= 1'b0;
    end
  end

  // Keep a RAM copy of the shadow slice registers for APB reads. The copy is read in the setup
  // cycle, and the merge and range check of a write are made on its data in the access cycle.
  // Words not written since reset read their reset value, so the RAM needs no sweep.
  logic                                         mirror_req;
  logic                                         mirror_we;
  logic [MIRROR_ADDR_W-1:0]                     mirror_addr;
  logic [     MIRROR_W-1:0]                     mirror_wdata;
  logic [     MIRROR_W-1:0]                     mirror_rdata;
  logic [   NUM_SLICES-1:0][NUM_SLICE_REGS-1:0] mirror_valid_q;
  logic                                         mirror_hit_q;
  logic [             31:0]                     slice_word;
  logic [             31:0]                     slice_merged;
  logic [             31:0]                     slice_stored;
  logic                                         slice_write;

  assign slice_write = access && write_q && (sel_q == SEL_SLICE);
  assign mirror_we   = slice_write;
  assign mirror_req  = mirror_we || (capture && (dec_sel == SEL_SLICE));
  assign mirror_addr = mirror_we ? {slice_q, reg_q} : {dec_slice, dec_reg};

  gk_ram_1rw #(
      .DEPTH(NUM_SLICES * 32),
      .WIDTH(MIRROR_W)
  ) u_mirror (
      .clk_i  (clk_i),
      .req_i  (mirror_req),
      .we_i   (mirror_we),
      .addr_i (mirror_addr),
      .wdata_i(mirror_wdata),
      .rdata_o(mirror_rdata)
  );

  // Merge and check a slice register write
  assign slice_word    = mirror_hit_q ? mirror_unpack(mirror_rdata) : slice_reg_reset_word(reg_q);
  assign slice_merged  = (slice_word & ~byte_mask) | (pwdata_i & byte_mask);
  assign slice_refused = slice_write && slice_reg_refused(reg_q, slice_merged);
  assign slice_stored  = slice_refused ? slice_word : (slice_merged & slice_reg_mask(reg_q));
  assign mirror_wdata  = mirror_pack(slice_stored);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mirror_valid_q <= '0;
      mirror_hit_q   <= 1'b0;
    end else begin
      if (capture) begin
        mirror_hit_q <= mirror_valid_q[dec_slice][slice_reg_slot(dec_reg)];
      end
      if (slice_write) begin
        mirror_valid_q[slice_q][slice_reg_slot(reg_q)] <= 1'b1;
      end
    end
  end

  // Issue counter reads in their own slots
  logic                                tx_apb_issue;
  logic                                drop_apb_issue;
  logic                                tx_result_valid;
  logic                                drop_result_valid;
  logic [          1:0][COUNTER_W-1:0] tx_result;
  logic [          0:0][COUNTER_W-1:0] drop_result;
  logic                                tx_sweep_done;
  logic                                drop_sweep_done;
  logic [COUNTER_W-1:0]                counter_value;
  logic                                counter_result;

  assign tx_apb_issue = access && counter_read && (sel_q == SEL_TX_LOW) && !counter_issued_q &&
      init_done_q && !tx_valid_i;
  assign drop_apb_issue = access && counter_read && (sel_q == SEL_DROP_LOW) &&
      !counter_issued_q && init_done_q;
  assign counter_result = counter_issued_q && !counter_done_q &&
      (((sel_q == SEL_TX_LOW) && tx_result_valid) || ((sel_q == SEL_DROP_LOW) && drop_result_valid));
  assign counter_value = (sel_q == SEL_TX_LOW) ? tx_result[counter_lane_q] : drop_result[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_issued_q <= 1'b0;
      counter_done_q   <= 1'b0;
      rdata_q          <= '0;
      capture_high_q   <= '0;
    end else begin
      if (capture) begin
        rdata_q <= read_value;
      end else if (counter_result) begin
        rdata_q        <= counter_value[HALF_W-1:0];
        capture_high_q <= counter_value[COUNTER_W-1:HALF_W];
      end

      if (complete || !psel_i) begin
        counter_issued_q <= 1'b0;
        counter_done_q   <= 1'b0;
      end else begin
        if (tx_apb_issue || drop_apb_issue) begin
          counter_issued_q <= 1'b1;
        end
        if (counter_result) begin
          counter_done_q <= 1'b1;
        end
      end
    end
  end

  assign prdata_o  = (sel_q == SEL_SLICE) ? slice_word : rdata_q;
  assign pready_o  = access && ready;
  assign pslverr_o = access && ready && error;

  // Transmit counters, bytes in lane 0 and packets in lane 1
  logic                           tx_op_valid;
  logic [SLICE_W-1:0]             tx_op_addr;
  logic [        1:0][HALF_W-1:0] tx_op_inc;

  assign tx_op_valid  = tx_valid_i || tx_apb_issue;
  assign tx_op_addr   = tx_valid_i ? tx_i.slice : counter_addr_q[SLICE_W-1:0];
  assign tx_op_inc[0] = HALF_W'(tx_i.len);
  assign tx_op_inc[1] = HALF_W'(1);

  gk_csr_counter #(
      .DEPTH(NUM_SLICES),
      .LANES(2)
  ) u_tx_counter (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sweep_done_o  (tx_sweep_done),
      .op_valid_i    (tx_op_valid),
      .op_read_i     (!tx_valid_i),
      .op_addr_i     (tx_op_addr),
      .op_inc_i      (tx_op_inc),
      .result_valid_o(tx_result_valid),
      .result_o      (tx_result)
  );

  // Queue drop events, TUSER drops go to the global counter
  logic [DROP_IDX_W-1:0] ing_drop_index, ro_drop_index, fifo_drop_index;
  logic fifo_empty;
  logic fifo_pop;

  function automatic logic [DROP_IDX_W-1:0] drop_index(gk_drop_t drop);
    if (drop.reason == DROP_TUSER) begin
      return {SLICE_W'(0), 4'(DROP_TUSER)};
    end
    return {drop.slice, 4'(drop.reason)};
  endfunction

  assign ing_drop_index = drop_index(ing_drop_i);
  assign ro_drop_index  = drop_index(ro_drop_i);
  assign fifo_pop       = !fifo_empty && drop_sweep_done && !drop_apb_issue;

  gk_csr_drop_fifo #(
      .WIDTH      (DROP_IDX_W),
      .DEPTH      (DROP_FIFO_DEPTH),
      .AFULL_LEVEL(DROP_AFULL_LEVEL)
  ) u_drop_fifo (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .push_a_i(ing_drop_valid_i),
      .data_a_i(ing_drop_index),
      .push_b_i(ro_drop_valid_i),
      .data_b_i(ro_drop_index),
      .pop_i   (fifo_pop),
      .empty_o (fifo_empty),
      .data_o  (fifo_drop_index),
      .afull_o (drop_afull_o)
  );

  // Drop counters
  logic [0:0][HALF_W-1:0] drop_op_inc;

  assign drop_op_inc[0] = HALF_W'(1);

  gk_csr_counter #(
      .DEPTH(DROP_DEPTH),
      .LANES(1)
  ) u_drop_counter (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sweep_done_o  (drop_sweep_done),
      .op_valid_i    (fifo_pop || drop_apb_issue),
      .op_read_i     (drop_apb_issue),
      .op_addr_i     (drop_apb_issue ? counter_addr_q : fifo_drop_index),
      .op_inc_i      (drop_op_inc),
      .result_valid_o(drop_result_valid),
      .result_o      (drop_result)
  );

  // Combine initialization
  logic init_done_d;

  assign init_done_d = (&unit_init_done_i) && tx_sweep_done && drop_sweep_done;

  // Commit the shadow set
  logic commit_request;

  assign commit_request = apply && (sel_q == SEL_COMMIT) && merged_q[0];

  gk_csr_config u_config (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .slice_write_i   (apply && (sel_q == SEL_SLICE)),
      .slice_i         (slice_q),
      .slice_reg_i     (reg_q),
      .slice_value_i   (slice_merged),
      .global_write_i  (apply),
      .global_sel_i    (sel_q),
      .global_value_i  (merged_q),
      .commit_request_i(commit_request),
      .commit_busy_i   (commit_busy_i),
      .commit_busy_o   (commit_busy),
      .commit_done_o   (commit_done),
      .commit_o        (commit_o),
      .global_shadow_o (global_shadow),
      .slice_cfg_o     (slice_cfg_o),
      .global_cfg_o    (global_cfg_o)
  );

  // Write control registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scratch_q    <= '0;
      int_enable_q <= '0;
    end else if (apply) begin
      case (sel_q)
        SEL_SCRATCH: scratch_q <= merged_q;
        SEL_INT_ENABLE: int_enable_q <= merged_q[INT_W-1:0] & INT_MASK;
        default: ;
      endcase
    end
  end

  // Run the indirect cap window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_index_q <= '0;
      cap_value_q <= '0;
      cap_busy_q  <= 1'b0;
      cap_valid_q <= 1'b0;
      cap_write_q <= 1'b0;
    end else begin
      if (apply && (sel_q == SEL_CAP_INDEX)) begin
        cap_index_q <= merged_q[FLOW_W-1:0];
      end
      if (apply && (sel_q == SEL_CAP_VALUE)) begin
        cap_value_q <= merged_q[CELL_CNT_W-1:0];
      end
      if (apply && (sel_q == SEL_CAP_CMD) && (merged_q[1:0] != 2'd0)) begin
        cap_busy_q  <= 1'b1;
        cap_valid_q <= 1'b1;
        cap_write_q <= (merged_q[1:0] == CAP_CMD_WRITE);
      end
      if (cap_valid_q && cap_req_ready_i) begin
        cap_valid_q <= 1'b0;
      end
      if (cap_rsp_valid_i) begin
        cap_busy_q <= 1'b0;
        if (!cap_write_q) begin
          cap_value_q <= cap_rsp_value_i;
        end
      end
    end
  end

  assign cap_req_valid_o = cap_valid_q;
  assign cap_req_write_o = cap_write_q;
  assign cap_req_flow_o  = cap_index_q;
  assign cap_req_value_o = cap_value_q;

  // Set and clear interrupt status
  logic [INT_W-1:0] int_set;

  always_comb begin
    int_set = '0;
    if (ing_drop_valid_i) begin
      int_set[ing_drop_i.reason] = 1'b1;
    end
    if (ro_drop_valid_i) begin
      int_set[ro_drop_i.reason] = 1'b1;
    end
    int_set[INT_TIMEOUT_SKIP]    = timeout_skip_i;
    int_set[INT_CREDIT_OVERFLOW] = credit_overflow_i;
    int_set[INT_INIT_DONE]       = init_done_d && !init_done_q;
    int_set[INT_COMMIT_DONE]     = commit_done;
    int_set                      = int_set & INT_MASK;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_status_q       <= '0;
      irq_q              <= 1'b0;
      init_done_q        <= 1'b0;
      credit_overflows_q <= '0;
      credit_overflow_q  <= 1'b0;
    end else begin
      if (apply && (sel_q == SEL_INT_STATUS)) begin
        int_status_q <= (int_status_q & ~clear_q) | int_set;
      end else begin
        int_status_q <= int_status_q | int_set;
      end
      irq_q       <= |(int_status_q & int_enable_q);
      init_done_q <= init_done_d;
      credit_overflow_q  <= credit_overflow_i;
      credit_overflows_q <= credit_overflows_now;
    end
  end

  // Count a credit overflow one cycle late and add it back on reads.
  // credit_overflow_i arrives late in the cycle from the chip's credit inputs, too late for the
  // carry of a 32-bit counter, and the read still sees the event from the cycle after it.
  assign credit_overflows_now = credit_overflows_q + 32'(credit_overflow_q);

  assign irq_o       = irq_q;
  assign init_done_o = init_done_q;

  // Bus protocol and event checks
  `GK_ASSERT(EnableFollowsSelect, penable_i |-> psel_i)
  `GK_ASSERT(AddressStable, access_q && psel_i |-> $stable(paddr_i) && $stable(pwrite_i))
  `GK_ASSERT(CapRequestStable, cap_req_valid_o && !cap_req_ready_i |=> cap_req_valid_o && $stable
                               (cap_req_flow_o))
  `GK_ASSERT(CapResponseWhileBusy, cap_rsp_valid_i |-> cap_busy_q)
  `GK_ASSERT(
      DropReasonKnown,
      ing_drop_valid_i |-> (ing_drop_i.reason != DROP_NONE) && (ing_drop_i.reason <= DROP_LATE))
  `GK_ASSERT(ReorderDropReasonKnown,
             ro_drop_valid_i |-> (ro_drop_i.reason != DROP_NONE) && (ro_drop_i.reason <= DROP_LATE))
  `GK_ASSERT_NEVER(TransmitDuringSweep, tx_valid_i && !tx_sweep_done)
  `GK_ASSERT_NEVER(ReadyWithoutAccess, pready_o && !(psel_i && penable_i))
  `GK_ASSERT_NEVER(MirrorReadMeetsWrite, mirror_we && capture)
  `GK_ASSERT(WriteDataStable, access_q && psel_i |-> $stable(pwdata_i) && $stable(pstrb_i))
  `GK_ASSERT_KNOWN(ReadyKnown, pready_o)
  `GK_ASSERT_KNOWN(IrqKnown, irq_o)

  // pprot_i carries no meaning here
  logic unused_prot;
  assign unused_prot = ^pprot_i;

endmodule
