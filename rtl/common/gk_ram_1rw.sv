// Single-port RAM wrapper
module gk_ram_1rw #(
  parameter int unsigned DEPTH = 1024,
  parameter int unsigned WIDTH = 32,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              req_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [WIDTH-1:0]  wdata_i,
  output logic [WIDTH-1:0]  rdata_o
);

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  // Write, or read with one cycle of latency
  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
    if (req_i && !we_i) begin
      rdata_q <= mem_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;

`ifndef SYNTHESIS
  // Check that the address is in range
  always_ff @(posedge clk_i) begin
    if (req_i && (int'(addr_i) >= DEPTH)) begin
      $error("[%0t] %m: address %0d out of range", $time, addr_i);
    end
  end
`endif

endmodule
