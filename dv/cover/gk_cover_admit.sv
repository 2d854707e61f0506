// Admission cover points

// Skip the file in the loopback bench, which holds no design to bind into
`ifndef GK_LOOPBACK
module gk_cover_admit
  import gk_pkg::*;
  import gk_admit_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  s1_valid_q,
    input logic [CELL_CNT_W-1:0] view_occ,
    input logic                  s2_valid_q,
    input logic                  s2_in_reserve_q,
    input logic                  s2_flow_ok,
    input logic                  s2_buffer_ok_q,
    input logic [     CMP_W-1:0] s2_used
);

  // Carry whether the slice held no cells when its request was checked
  logic idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= s1_valid_q && (view_occ == '0);
    end
  end

  // An idle slice is admitted on its reservation while no shared cell is free
  reserve_usable_when_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q && idle_q && s2_in_reserve_q && s2_flow_ok && s2_buffer_ok_q
      && (s2_used >= CMP_W'(NUM_CELLS)));

endmodule

bind gk_admit gk_cover_admit u_cover_admit (.*);

`endif
