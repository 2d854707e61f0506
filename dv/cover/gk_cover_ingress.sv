// Ingress cover points

// Skip the file in the loopback bench, which holds no design to bind into
`ifndef GK_LOOPBACK
module gk_cover_ingress
  import gk_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     drop_valid_o,
    input gk_drop_t drop_o
);

  // Count every drop reason the ingress reports
  covergroup drop_reasons_cg @(posedge clk_i iff (rst_ni && drop_valid_o));
    reason: coverpoint drop_o.reason {
      bins eth = {DROP_ETH};
      bins ip = {DROP_IP};
      bins udp = {DROP_UDP};
      bins gtp = {DROP_GTP};
      bins length = {DROP_LENGTH};
      bins tuser = {DROP_TUSER};
      bins flow_cap = {DROP_FLOW_CAP};
      bins buffer = {DROP_BUFFER};
    }
  endgroup

  drop_reasons_cg drop_reasons = new();

endmodule

bind gk_ingress gk_cover_ingress u_cover_ingress (.*);

`endif
