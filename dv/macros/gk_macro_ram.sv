// Simulation model of a one-port fakeram macro
module gk_macro_ram #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Write a whole row, or read one with one cycle of latency.
  // The library promises no output hold, so the output is unknown after any cycle without a
  // read.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

`ifndef SYNTHESIS
  // Spoil the whole array on an unknown enable or address. Yosys reads this model in
  // elaboration, so the loop stays out of its view.
  always @(posedge clk) begin
    if ((ce_in !== 1'b0) && $isunknown({ce_in, we_in, addr_in})) begin
      for (int unsigned k = 0; k < DEPTH; k++) begin
        mem[k] <= 'x;
      end
    end
  end
`endif

`ifndef SYNTHESIS
  // Load a row directly, for tests that preset contents
  function automatic void load(input logic [ADDR_W-1:0] address, input logic [WIDTH-1:0] data);
    mem[address] = data;
  endfunction
`endif

endmodule
