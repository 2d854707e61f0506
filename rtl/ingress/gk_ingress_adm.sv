// Ingress admission requests
module gk_ingress_adm
  import gk_pkg::*;
#(
    parameter int unsigned ID_W = 5
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // Assertions sample the reset in their disable clause
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Parse results in packet order
    input logic                push_valid_i,
    input logic     [ID_W-1:0] push_id_i,
    input gk_drop_e            push_reason_i,
    input gk_occ_t             push_occ_i,

    // Admission
    output logic        adm_req_valid_o,
    input  logic        adm_req_ready_i,
    output gk_occ_t     adm_req_o,
    input  logic        adm_rsp_valid_i,
    input  gk_adm_rsp_t adm_rsp_i,

    // Packet fates in packet order
    output logic                         fate_valid_o,
    output logic       [       ID_W-1:0] fate_id_o,
    output logic                         fate_admit_o,
    output gk_drop_e                     fate_reason_o,
    output logic       [    SLICE_W-1:0] fate_slice_o,
    output logic       [PKT_CELLS_W-1:0] fate_ncells_o,
    output gk_ro_cfg_t                   fate_ro_cfg_o
);

  `include "gk_assert.svh"

  localparam int unsigned NUM_IDS = 1 << ID_W;
  localparam int unsigned ADM_DEPTH = 4;
  localparam int unsigned RSP_DELAY = 3;
  localparam int unsigned ADM_PTR_W = $clog2(ADM_DEPTH);
  localparam int unsigned ADM_COUNT_W = ADM_PTR_W + 1;

  typedef struct packed {
    logic [ID_W-1:0] id;
    logic            request;
    gk_drop_e        reason;
    gk_occ_t         occ;
  } adm_entry_t;

  // Queue admission requests
  adm_entry_t                   adm_mem_q      [ADM_DEPTH];
  logic       [ADM_COUNT_W-1:0] adm_wr_q;
  logic       [ADM_COUNT_W-1:0] adm_rd_q;
  adm_entry_t                   adm_head;
  adm_entry_t                   adm_push_entry;
  logic                         adm_head_valid;
  logic                         adm_issue;
  logic                         issued_q;
  assign adm_push_entry = '{
          id: push_id_i,
          request: push_reason_i == DROP_NONE,
          reason: push_reason_i,
          occ: push_occ_i
      };
  assign adm_head = adm_mem_q[adm_rd_q[ADM_PTR_W-1:0]];
  assign adm_head_valid = adm_wr_q != adm_rd_q;
  assign adm_issue = adm_head_valid && !issued_q && (!adm_head.request || adm_req_ready_i);
  assign adm_req_valid_o = adm_head_valid && !issued_q && adm_head.request;
  assign adm_req_o = adm_head.occ;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adm_wr_q <= '0;
      adm_rd_q <= '0;
      issued_q <= 1'b0;
    end else begin
      if (push_valid_i) begin
        adm_wr_q <= adm_wr_q + 1'b1;
      end
      if (adm_issue) begin
        adm_rd_q <= adm_rd_q + 1'b1;
      end
      issued_q <= adm_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_valid_i) begin
      adm_mem_q[adm_wr_q[ADM_PTR_W-1:0]] <= adm_push_entry;
    end
  end

  // Wait for the admission answer
  logic       [RSP_DELAY-1:0] wait_valid_q;
  adm_entry_t                 wait_entry_q [RSP_DELAY];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q <= '0;
      fate_valid_o <= 1'b0;
    end else begin
      wait_valid_q <= {wait_valid_q[RSP_DELAY-2:0], adm_issue};
      fate_valid_o <= wait_valid_q[RSP_DELAY-1];
    end
  end

  always_ff @(posedge clk_i) begin
    wait_entry_q[0] <= adm_head;
    for (int i = 1; i < RSP_DELAY; i++) begin
      wait_entry_q[i] <= wait_entry_q[i-1];
    end
    if (wait_valid_q[RSP_DELAY-1]) begin
      fate_id_o <= wait_entry_q[RSP_DELAY-1].id;
      fate_slice_o <= wait_entry_q[RSP_DELAY-1].occ.slice;
      fate_ncells_o <= wait_entry_q[RSP_DELAY-1].occ.ncells;
      fate_ro_cfg_o <= adm_rsp_i.ro_cfg;
      if (wait_entry_q[RSP_DELAY-1].request) begin
        fate_admit_o  <= adm_rsp_i.admit;
        fate_reason_o <= adm_rsp_i.reason;
      end else begin
        fate_admit_o  <= 1'b0;
        fate_reason_o <= wait_entry_q[RSP_DELAY-1].reason;
      end
    end
  end

  // Check admission requests
  `GK_ASSERT(RequestStable_A, adm_req_valid_o && !adm_req_ready_i |=> adm_req_valid_o && $stable
                              (adm_req_o))
  `GK_ASSERT_NEVER(RequestSpacing_A, adm_req_valid_o && adm_req_ready_i && issued_q)
  `GK_ASSERT(ResponseOnTime_A,
             wait_valid_q[RSP_DELAY-1] && wait_entry_q[RSP_DELAY-1].request |-> adm_rsp_valid_i)
  `GK_ASSERT_NEVER(
      ResponseUnexpected_A,
      adm_rsp_valid_i && !(wait_valid_q[RSP_DELAY-1] && wait_entry_q[RSP_DELAY-1].request))
  `GK_ASSERT_NEVER(AdmissionOverflow_A,
                   push_valid_i && (adm_wr_q - adm_rd_q == ADM_COUNT_W'(ADM_DEPTH)))

`ifndef SYNTHESIS
  // Check that each packet asks once
  logic [NUM_IDS-1:0] asked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asked_q <= '0;
    end else begin
      if (push_valid_i) begin
        asked_q[push_id_i] <= 1'b0;
      end
      if (adm_req_valid_o && adm_req_ready_i) begin
        asked_q[adm_head.id] <= 1'b1;
      end
    end
  end

  `GK_ASSERT_NEVER(RequestTwice_A, adm_req_valid_o && adm_req_ready_i && asked_q[adm_head.id])
`endif

endmodule
