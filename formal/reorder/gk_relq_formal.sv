// Release queue order harness
module gk_relq_formal
  import gk_pkg::*;
  import gk_reorder_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input gk_ro_job_t job_i,
    input logic       enq_ready_i
);

  `include "gk_assert.svh"

  localparam int unsigned PLACE_W = CELL_CNT_W + 2;

  // The outputs are checked by the bound gk_relq_props
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  enq_valid;
  logic [    CELL_W-1:0] enq_head;
  logic [CELL_CNT_W-1:0] used;
  /* verilator lint_on UNUSEDSIGNAL */
  // The proof starts from this value to hold reset in its first cycle
  /* verilator lint_off PROCASSINIT */
  logic                  first_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  gk_reorder_relq u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_i      (job_i),
      .enq_valid_o(enq_valid),
      .enq_ready_i(enq_ready_i),
      .enq_head_o (enq_head),
      .used_o     (used)
  );

  // Hold reset in the first cycle only
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Read the reference queue of the bound checker from its front
  logic [NUM_CELLS-1:0][CELL_W-1:0] model;
  logic [NUM_CELLS-1:0] model_valid;

  for (genvar k = 0; k < NUM_CELLS; k++) begin : gen_model
    assign model[k] = u_dut.u_props.model_q[CELL_W'(u_dut.u_props.model_rd_q+CELL_W'(k))];
    assign model_valid[k] = CELL_CNT_W'(k) < u_dut.u_props.model_count_q;
  end

  // Send jobs as the decision stage does: valid exactly when the mask has an entry, and every
  // entry a handle that is neither queued nor twice in the job
  always_comb begin
    if (rst_ni) begin
      assume (job_i.valid == (job_i.mask != '0));
      for (int j = 0; j < WINDOW; j++) begin
        for (int k = 0; k < NUM_CELLS; k++) begin
          if (job_i.mask[j] && model_valid[k]) begin
            assume (u_dut.u_props.entry[j] != model[k]);
          end
        end
        for (int k = j + 1; k < WINDOW; k++) begin
          if (job_i.mask[j] && job_i.mask[k]) begin
            assume (u_dut.u_props.entry[j] != u_dut.u_props.entry[k]);
          end
        end
      end
    end
  end

  // Keep the queued handles distinct, which the job assumptions give
  for (genvar k = 0; k < NUM_CELLS; k++) begin : gen_model_check
    for (genvar m = k + 1; m < NUM_CELLS; m++) begin : gen_pair
      `GK_ASSERT(ModelDistinct, !model_valid[m] || (model[k] != model[m]))
    end
  end

  // Stored entries outside the tail copy sit in the bank rows from the read pointer on
  logic [NUM_CELLS-1:0][CELL_W-1:0] bank_entry;

  for (genvar e = 0; e < NUM_CELLS; e++) begin : gen_bank_entry
    localparam int unsigned BANK = (e / RELQ_LANES) % RELQ_BANKS;
    localparam int unsigned ROW = e / WINDOW;
    localparam int unsigned LANE = e % RELQ_LANES;

    assign bank_entry[e] = u_dut.g_bank[BANK].u_bank.g_array.mem_q[ROW][LANE*CELL_W+:CELL_W];
  end

  for (genvar i = 0; i < NUM_CELLS; i++) begin : gen_stored_check
    logic [CELL_W-1:0] pointer;
    logic in_tail;

    assign pointer = u_dut.read_ptr_q + CELL_W'(i);
    assign in_tail = (pointer[CELL_W-1:RELQ_LANE_W] == u_dut.write_ptr_q[CELL_W-1:RELQ_LANE_W])
        && (pointer[RELQ_LANE_W-1:0] < u_dut.write_ptr_q[RELQ_LANE_W-1:0]);

    `GK_ASSERT(StoredMatch,
               (CELL_CNT_W'(i) >= u_dut.stored_q) || in_tail
               || (bank_entry[pointer] == model[CELL_W'(u_dut.u_props.stored_place+PLACE_W'(i))]))
  end

  // Reach a full queue, a handle leaving with others behind it, and a read of the tail copy
  QueueFull :
  cover property (@(posedge clk_i) rst_ni
                  && (u_dut.u_props.model_count_q == CELL_CNT_W'(NUM_CELLS)));
  LeaveWithFullQueue :
  cover property (@(posedge clk_i) rst_ni && u_dut.out_pop
                  && (u_dut.stored_q == CELL_CNT_W'(NUM_CELLS - 3)));
  ReadTail :
  cover property (@(posedge clk_i) rst_ni && u_dut.read_issue && u_dut.read_from_tail);

endmodule
