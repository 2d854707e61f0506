// Class picker of one slice
module gk_sched_class
  import gk_pkg::*;
  import gk_sched_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic [NUM_DRR_CLASSES-1:0][QUANTUM_W-1:0] quantum_i,
    input  logic [       NUM_CAPS-1:0]                cap_ok_i,
    input  logic                                      note_valid_i,
    input  logic [        CLASS_W-1:0]                note_cls_i,
    input  logic                                      pick_i,
    input  logic [        CLASS_W-1:0]                pick_cls_i,
    input  logic                                      debit_valid_i,
    input  logic [        CLASS_W-1:0]                debit_cls_i,
    input  logic [          LEN_W-1:0]                debit_len_i,
    output logic                                      want_o,
    output logic [        CLASS_W-1:0]                cls_o,
    output logic                                      busy_o
);

  `include "gk_assert.svh"

  typedef logic signed [DEFICIT_W-1:0] deficit_t;

  logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] count_q;
  logic [NUM_CLASSES-1:0] busy;
  deficit_t [NUM_DRR_CLASSES-1:0] deficit_q, deficit_d;
  logic [DRR_PTR_W-1:0] ptr_q, ptr_next;
  logic drr_ready, move, found;

  function automatic logic [DRR_PTR_W-1:0] drr_step(logic [DRR_PTR_W-1:0] ptr, int unsigned by);
    int unsigned sum;
    sum = int'(unsigned'(ptr)) + by;
    if (sum >= NUM_DRR_CLASSES) begin
      sum -= NUM_DRR_CLASSES;
    end
    return DRR_PTR_W'(sum);
  endfunction

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      busy[c] = count_q[c] != '0;
    end
  end

  assign busy_o = busy != '0;

  // Pick strict classes under their caps, then the DRR class
  assign drr_ready = busy[FIRST_DRR_CLASS+int'(unsigned'(ptr_q))] && (deficit_q[ptr_q] > 0);

  always_comb begin
    want_o = 1'b1;
    if (busy[0] && cap_ok_i[0]) begin
      cls_o = CLASS_W'(0);
    end else if (busy[1] && cap_ok_i[1]) begin
      cls_o = CLASS_W'(1);
    end else begin
      cls_o  = CLASS_W'(FIRST_DRR_CLASS) + CLASS_W'(ptr_q);
      want_o = drr_ready;
    end
  end

  // Find the next busy DRR class in round-robin order
  always_comb begin
    ptr_next = ptr_q;
    found = 1'b0;
    for (int unsigned k = 1; k <= NUM_DRR_CLASSES; k++) begin
      if (!found && busy[FIRST_DRR_CLASS+int'(unsigned'(drr_step(ptr_q, k)))]) begin
        ptr_next = drr_step(ptr_q, k);
        found = 1'b1;
      end
    end
  end

  assign move = !drr_ready && found;

  // Count packets per class
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        count_q[c] <= count_q[c] + CELL_CNT_W'(note_valid_i && (note_cls_i == CLASS_W'(c)))
                                 - CELL_CNT_W'(pick_i && (pick_cls_i == CLASS_W'(c)));
      end
    end
  end

  // Credit a quantum on arrival and clear the class it leaves empty
  always_comb begin
    for (int unsigned c = 0; c < NUM_DRR_CLASSES; c++) begin
      deficit_t base, add, sub;
      base = deficit_q[c];
      if (move && (ptr_q == DRR_PTR_W'(c)) && (ptr_next != ptr_q) && !busy[FIRST_DRR_CLASS+c]) begin
        base = '0;
      end
      add = (move && (ptr_next == DRR_PTR_W'(c))) ? deficit_t'(quantum_i[c]) : '0;
      sub = (debit_valid_i && (debit_cls_i == CLASS_W'(FIRST_DRR_CLASS + c)))
          ? deficit_t'(debit_len_i) : '0;
      deficit_d[c] = base + add - sub;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q     <= '0;
      deficit_q <= '0;
    end else begin
      if (move) begin
        ptr_q <= ptr_next;
      end
      deficit_q <= deficit_d;
    end
  end

  // A pick always names a class with packets
  `GK_ASSERT(pick_busy_a, pick_i |-> busy[pick_cls_i])
  `GK_ASSERT_NEVER(count_overflow_a, note_valid_i && (count_q[note_cls_i] == '1))

endmodule
