// One-read one-write RAM wrapper
module gk_ram_1r1w #(
  parameter int unsigned DEPTH = 1024,
  parameter int unsigned WIDTH = 32,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              rd_en_i,
  input  logic [ADDR_W-1:0] rd_addr_i,
  output logic [WIDTH-1:0]  rd_data_o,
  input  logic              wr_en_i,
  input  logic [ADDR_W-1:0] wr_addr_i,
  input  logic [WIDTH-1:0]  wr_data_i
);

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rd_data_q;

  // Write, and read with one cycle of latency
  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
    if (rd_en_i) begin
      rd_data_q <= mem_q[rd_addr_i];
    end
  end

`ifdef SYNTHESIS
  assign rd_data_o = rd_data_q;
`else
  // Return unknown data for a read that meets a write on one address, as the
  // macro gives no ordering there; the user must forward the write instead
  logic collide_q;

  always_ff @(posedge clk_i) begin
    collide_q <= rd_en_i && wr_en_i && (rd_addr_i == wr_addr_i);
  end

  assign rd_data_o = collide_q ? {WIDTH{1'bx}} : rd_data_q;

  // Check that addresses are in range
  always_ff @(posedge clk_i) begin
    if (rd_en_i && (int'(rd_addr_i) >= DEPTH)) begin
      $error("[%0t] %m: read address %0d out of range", $time, rd_addr_i);
    end
    if (wr_en_i && (int'(wr_addr_i) >= DEPTH)) begin
      $error("[%0t] %m: write address %0d out of range", $time, wr_addr_i);
    end
  end
`endif

endmodule
