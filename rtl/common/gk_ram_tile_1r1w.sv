// 1R1W register file macro tile
module gk_ram_tile_1r1w #(
  parameter  int unsigned SHAPE  = 0,
  localparam int unsigned DEPTH  = gk_ram_pkg::REGFILE_DEPTH[SHAPE],
  localparam int unsigned WIDTH  = gk_ram_pkg::REGFILE_WIDTH[SHAPE],
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk_i,
  input  logic              rd_en_i,
  input  logic [ADDR_W-1:0] rd_addr_i,
  output logic [ WIDTH-1:0] rd_data_o,
  input  logic              wr_en_i,
  input  logic [ADDR_W-1:0] wr_addr_i,
  input  logic [ WIDTH-1:0] wr_data_i
);

  // Write whole rows, as the wrapper has no byte enables
  logic [WIDTH-1:0] wr_mask;

  assign wr_mask = '1;

  // Place the macro of the chosen shape. Every shape uses one block name, so that a test
  // can load rows into the simulation model through one path.
  if (SHAPE == 0) begin : g_macro
    fakeregfile_32x46 u_macro (
        .rclk     (clk_i),
        .ren_in   (rd_en_i),
        .raddr_in (rd_addr_i),
        .rdata_out(rd_data_o),
        .wclk     (clk_i),
        .wen_in   (wr_en_i),
        .waddr_in (wr_addr_i),
        .wdata_in (wr_data_i),
        .wmask_in (wr_mask)
    );
  end else if (SHAPE == 1) begin : g_macro
    fakeregfile_64x64 u_macro (
        .rclk     (clk_i),
        .ren_in   (rd_en_i),
        .raddr_in (rd_addr_i),
        .rdata_out(rd_data_o),
        .wclk     (clk_i),
        .wen_in   (wr_en_i),
        .waddr_in (wr_addr_i),
        .wdata_in (wr_data_i),
        .wmask_in (wr_mask)
    );
  end else begin : g_macro
    fakeregfile_128x64 u_macro (
        .rclk     (clk_i),
        .ren_in   (rd_en_i),
        .raddr_in (rd_addr_i),
        .rdata_out(rd_data_o),
        .wclk     (clk_i),
        .wen_in   (wr_en_i),
        .waddr_in (wr_addr_i),
        .wdata_in (wr_data_i),
        .wmask_in (wr_mask)
    );
  end

endmodule
