// Egress credit cover points

// Skip the file in the loopback bench, which holds no design to bind into
`ifndef GK_LOOPBACK
module gk_cover_egress
  import gk_pkg::*;
  import gk_egress_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      credit_valid_i,
    input logic [CREDIT_UNITS_W-1:0] credit_units_i,
    input logic [  CREDIT_CNT_W-1:0] credit_q,
    input logic                      active_q,
    input logic                      info_valid_i,
    input gk_egress_pkt_t            info_i
);

  // Count credit returns by size
  covergroup credit_units_cg @(posedge clk_i iff (rst_ni && credit_valid_i));
    units: coverpoint credit_units_i {
      bins one = {1};
      bins several = {[2:$]};
    }
  endgroup

  credit_units_cg credit_units = new();

  // A single returned unit completes the credit of a waiting packet
  one_unit_starts_packet_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      credit_valid_i && (credit_units_i == CREDIT_UNITS_W'(1)) && !active_q && info_valid_i
      && ((CREDIT_CNT_W + 1)'(credit_q) + 1 == (CREDIT_CNT_W + 1)'(info_i.beats)));

  // Credits arrive one unit at a time in consecutive cycles
  one_unit_run_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (credit_valid_i && (credit_units_i == CREDIT_UNITS_W'(1)))
      ##1 (credit_valid_i && (credit_units_i == CREDIT_UNITS_W'(1)))
      ##1 (credit_valid_i && (credit_units_i == CREDIT_UNITS_W'(1))));

endmodule

bind gk_egress_out gk_cover_egress u_cover_egress (.*);

`endif
