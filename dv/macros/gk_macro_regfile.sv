// Simulation model of a 1R1W fakeregfile macro
module gk_macro_regfile #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Write the masked bits of a row
  always @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

`ifndef SYNTHESIS
  // Spoil the whole array on an unknown enable or address. Yosys reads this model in
  // elaboration, so the loop stays out of its view.
  always @(posedge wclk) begin
    if ((wen_in !== 1'b0) && $isunknown({wen_in, waddr_in})) begin
      for (int unsigned k = 0; k < DEPTH; k++) begin
        mem[k] <= 'x;
      end
    end
  end
`endif

  // Read with one cycle of latency.
  // The output is unknown after a cycle without a read, and after a read of the row being
  // written, because the library promises neither a hold nor an order.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !(wen_in !== 1'b0 && raddr_in == waddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

`ifndef SYNTHESIS
  // Load a row directly, for tests that preset contents
  function automatic void load(input logic [ADDR_W-1:0] address, input logic [WIDTH-1:0] data);
    mem[address] = data;
  endfunction
`endif

endmodule
