// One-read one-write RAM wrapper
module gk_ram_1r1w #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 32,
    // Size of the whole array that this instance is a part of, which decides flops or macros
    parameter int unsigned ARRAY_BITS = DEPTH * WIDTH,
    parameter bit FALLING_EDGE_DATA = 1'b0,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i
);

  if (ARRAY_BITS <= gk_ram_pkg::FLOP_MAX_BITS) begin : g_array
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

    function automatic void load(input logic [ADDR_W-1:0] address, input logic [WIDTH-1:0] data);
      mem_q[address] = data;
    endfunction
`endif
  end else begin : g_array
    localparam int unsigned SHAPE = gk_ram_pkg::regfile_pick(DEPTH, WIDTH);
    localparam int unsigned TILE_DEPTH = gk_ram_pkg::REGFILE_DEPTH[SHAPE];
    localparam int unsigned TILE_WIDTH = gk_ram_pkg::REGFILE_WIDTH[SHAPE];
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLUMNS * TILE_WIDTH;

    logic [TILE_ADDR_W-1:0] rd_offset;
    logic [TILE_ADDR_W-1:0] wr_offset;
    logic [      ROW_W-1:0] rd_row;
    logic [      ROW_W-1:0] wr_row;
    logic [      ROW_W-1:0] rd_row_q;
    logic [      PAD_W-1:0] wr_data_pad;
    logic [       ROWS-1:0] row_rd_en;
    logic [       ROWS-1:0] row_wr_en;
    logic [TILE_ADDR_W-1:0] macro_rd_offset;
    logic [TILE_ADDR_W-1:0] macro_wr_offset;
    logic [      PAD_W-1:0] macro_wr_data;
    logic [      ROW_W-1:0] macro_rd_row;
    logic [      ROW_W-1:0] macro_wr_row;
    // The padding columns of the last tile are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [      PAD_W-1:0] row_data    [ROWS];
    /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
    // A loaded row waits here, numbered, until each tile of its row has taken its columns
    logic        [PAD_W-1:0] load_data  [DEPTH];
    int unsigned             load_number[DEPTH];
    int unsigned             load_count;

    initial begin
      load_count = 0;
      for (int unsigned k = 0; k < DEPTH; k++) begin
        load_number[k] = 0;
      end
    end

    function automatic void load(input logic [ADDR_W-1:0] address, input logic [WIDTH-1:0] data);
      load_count++;
      load_data[address]   = PAD_W'(data);
      load_number[address] = load_count;
    endfunction
`endif

    // Split addresses into tile row and offset
    if (ROWS > 1) begin : g_rows
      assign rd_offset = rd_addr_i[TILE_ADDR_W-1:0];
      assign wr_offset = wr_addr_i[TILE_ADDR_W-1:0];
      assign rd_row = rd_addr_i[ADDR_W-1:TILE_ADDR_W];
      assign wr_row = wr_addr_i[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign rd_offset = TILE_ADDR_W'(rd_addr_i);
      assign wr_offset = TILE_ADDR_W'(wr_addr_i);
      assign rd_row = '0;
      assign wr_row = '0;
    end

    assign wr_data_pad = PAD_W'(wr_data_i);

    if (FALLING_EDGE_DATA) begin : g_launch
      // Launch the macro addresses and write data on the falling edge.
      // From a rising-edge flop these pins miss their 50 ps hold wherever the macro clock arrives
      // late, and clock tree synthesis runs out of hold buffers. From the falling edge they have
      // about half a cycle of hold, and the macros still take the operation at the rising edge
      // that ends its cycle. Only the tile row decode of the enables follows the launch, so
      // rd_en_i and wr_en_i keep the whole cycle, because a user's write enable can be a long
      // path.
      always_ff @(negedge clk_i) begin
        macro_rd_offset <= rd_offset;
        macro_wr_offset <= wr_offset;
        macro_wr_data   <= wr_data_pad;
        macro_rd_row    <= rd_row;
        macro_wr_row    <= wr_row;
      end
    end else begin : g_launch
      assign macro_rd_offset = rd_offset;
      assign macro_wr_offset = wr_offset;
      assign macro_wr_data   = wr_data_pad;
      assign macro_rd_row    = rd_row;
      assign macro_wr_row    = wr_row;
    end

    // Decode the tile row enables
    always_comb begin
      for (int unsigned r = 0; r < ROWS; r++) begin
        row_rd_en[r] = rd_en_i && (macro_rd_row == ROW_W'(r));
        row_wr_en[r] = wr_en_i && (macro_wr_row == ROW_W'(r));
      end
    end

    // Tile the array in depth and width
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        gk_ram_tile_1r1w #(
            .SHAPE(SHAPE)
        ) u_tile (
            .clk_i    (clk_i),
            .rd_en_i  (row_rd_en[r]),
            .rd_addr_i(macro_rd_offset),
            .rd_data_o(row_data[r][c*TILE_WIDTH+:TILE_WIDTH]),
            .wr_en_i  (row_wr_en[r]),
            .wr_addr_i(macro_wr_offset),
            .wr_data_i(macro_wr_data[c*TILE_WIDTH+:TILE_WIDTH])
        );

`ifndef SYNTHESIS
        // Take the loads of this tile that are newer than the last taken
        int unsigned taken;

        initial taken = 0;

        always @(load_count) begin
          for (int unsigned k = 0; k < TILE_DEPTH; k++) begin
            if ((r * TILE_DEPTH + k < DEPTH) && (load_number[r*TILE_DEPTH+k] > taken)) begin
              u_tile.g_macro.u_macro.load(TILE_ADDR_W'(k),
                                          load_data[r*TILE_DEPTH+k][c*TILE_WIDTH+:TILE_WIDTH]);
            end
          end
          taken = load_count;
        end
`endif
      end
    end

    // Register the read row, as the tiles register their data
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_row_q <= macro_rd_row;
      end
    end

    assign rd_data_o = row_data[rd_row_q][WIDTH-1:0];
  end

`ifndef SYNTHESIS
  // Load a row directly, for tests that preset contents
  function automatic void load(input logic [ADDR_W-1:0] address, input logic [WIDTH-1:0] data);
    g_array.load(address, data);
  endfunction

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
