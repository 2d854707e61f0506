// One-port RAM macro tile
module gk_ram_tile_1rw #(
  parameter  int unsigned SHAPE  = 0,
  localparam int unsigned DEPTH  = gk_ram_pkg::RAM_DEPTH[SHAPE],
  localparam int unsigned WIDTH  = gk_ram_pkg::RAM_WIDTH[SHAPE],
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk_i,
  input  logic              ce_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [ WIDTH-1:0] wdata_i,
  output logic [ WIDTH-1:0] rdata_o
);

  // Place the macro of the chosen shape. Every shape uses one block name, so that a test
  // can load rows into the simulation model through one path.
  if (SHAPE == 0) begin : g_macro
    fakeram7_64x256 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (SHAPE == 1) begin : g_macro
    fakeram7_256x256 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (SHAPE == 2) begin : g_macro
    fakeram7_256x32 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else begin : g_macro
    fakeram7_2048x39 u_macro (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end

endmodule
