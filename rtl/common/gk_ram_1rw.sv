// Single-port RAM wrapper
module gk_ram_1rw #(
    parameter  int unsigned DEPTH               = 1024,
    parameter  int unsigned WIDTH               = 32,
    parameter  int unsigned READ_LATENCY        = 1,
    parameter  bit          DEEP_TILES          = 1'b0,
    parameter  bit          FALLING_EDGE_INPUTS = 1'b0,
    localparam int unsigned ADDR_W              = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  `include "gk_assert.svh"

  logic [WIDTH-1:0] array_data;

  if (DEPTH * WIDTH <= gk_ram_pkg::FLOP_MAX_BITS) begin : g_array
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

    assign array_data = rdata_q;

`ifndef SYNTHESIS
    function automatic void load(input logic [ADDR_W-1:0] address, input logic [WIDTH-1:0] data);
      mem_q[address] = data;
    endfunction
`endif
  end else begin : g_array
    localparam int unsigned AREA_SHAPE = gk_ram_pkg::ram_pick(DEPTH, WIDTH);
    localparam int unsigned DEEP_SHAPE = gk_ram_pkg::ram_pick_deep(DEPTH, WIDTH);
    localparam int unsigned SHAPE = DEEP_TILES ? DEEP_SHAPE : AREA_SHAPE;
    localparam int unsigned TILE_DEPTH = gk_ram_pkg::RAM_DEPTH[SHAPE];
    localparam int unsigned TILE_WIDTH = gk_ram_pkg::RAM_WIDTH[SHAPE];
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLUMNS * TILE_WIDTH;

    logic [TILE_ADDR_W-1:0] offset;
    logic [      ROW_W-1:0] row;
    logic [      PAD_W-1:0] wdata_pad;
    logic [       ROWS-1:0] row_ce;
    logic [       ROWS-1:0] macro_ce;
    logic                   macro_we;
    logic [TILE_ADDR_W-1:0] macro_offset;
    logic [      PAD_W-1:0] macro_wdata;
    // The padding columns of the last tile are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [      PAD_W-1:0] row_data     [ROWS];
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

    // Split the address into tile row and offset
    if (ROWS > 1) begin : g_rows
      assign offset = addr_i[TILE_ADDR_W-1:0];
      assign row = addr_i[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign offset = TILE_ADDR_W'(addr_i);
      assign row = '0;
    end

    assign wdata_pad = PAD_W'(wdata_i);

    // Decode the tile row enables
    always_comb begin
      for (int unsigned r = 0; r < ROWS; r++) begin
        row_ce[r] = req_i && (row == ROW_W'(r));
      end
    end

    if (FALLING_EDGE_INPUTS) begin : g_launch
      logic [       ROWS-1:0] ce_q;
      logic                   we_q;
      logic [TILE_ADDR_W-1:0] offset_q;
      logic [      PAD_W-1:0] wdata_q;

      // Launch the macro inputs on the falling edge.
      // A rising-edge flop clears the macros' 50 ps hold by only a few picoseconds at BC, so
      // clock tree synthesis buffers nearly every macro pin. From the falling edge the inputs
      // have about 1.2 ns of hold and 1.1 ns of setup, and the macros still take the operation
      // at the rising edge that ends its cycle.
      // The enables have no reset of their own. They follow req_i at every falling edge, so
      // the user must hold req_i low in reset, which clears them in the first cycle of reset.
      always_ff @(negedge clk_i) begin
        ce_q     <= row_ce;
        we_q     <= we_i;
        offset_q <= offset;
        wdata_q  <= wdata_pad;
      end

      assign macro_ce     = ce_q;
      assign macro_we     = we_q;
      assign macro_offset = offset_q;
      assign macro_wdata  = wdata_q;
    end else begin : g_launch
      assign macro_ce     = row_ce;
      assign macro_we     = we_i;
      assign macro_offset = offset;
      assign macro_wdata  = wdata_pad;
    end

    // Tile the array in depth and width
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        gk_ram_tile_1rw #(
            .SHAPE(SHAPE)
        ) u_tile (
            .clk_i  (clk_i),
            .ce_i   (macro_ce[r]),
            .we_i   (macro_we),
            .addr_i (macro_offset),
            .wdata_i(macro_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
            .rdata_o(row_data[r][c*TILE_WIDTH+:TILE_WIDTH])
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

    if (READ_LATENCY > 1) begin : g_select
      logic [ ROWS-1:0] rd_select_q;
      logic [PAD_W-1:0] selected;

      // Register a one-hot select per tile row
      // The row is decoded ahead of the register so that each tile row has its own select flop.
      // An encoded select shared by the mux of every tile row missed setup in layout.
      always_ff @(posedge clk_i) begin
        for (int unsigned r = 0; r < ROWS; r++) begin
          rd_select_q[r] <= macro_ce[r] && !macro_we;
        end
      end

      // Combine the gated tile rows
      always_comb begin
        selected = '0;
        for (int unsigned r = 0; r < ROWS; r++) begin
          selected = selected | (row_data[r] & {PAD_W{rd_select_q[r]}});
        end
      end

      assign array_data = selected[WIDTH-1:0];
    end else begin : g_select
      logic [ROW_W-1:0] rd_row_q;

      // Register the read row, as the tiles register their data
      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          rd_row_q <= row;
        end
      end

      assign array_data = row_data[rd_row_q][WIDTH-1:0];
    end
  end

  // Register the selected row for a two-cycle read
  if (READ_LATENCY > 1) begin : g_output
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      rdata_q <= array_data;
    end

    assign rdata_o = rdata_q;
  end else begin : g_output
    assign rdata_o = array_data;
  end

  `GK_ASSERT_STATIC(ReadLatencyOneOrTwo, (READ_LATENCY == 1) || (READ_LATENCY == 2))
  `GK_ASSERT_STATIC(FallingEdgeTwoCycleRead, !FALLING_EDGE_INPUTS || (READ_LATENCY == 2))

`ifndef SYNTHESIS
  // Load a row directly, for tests that preset contents
  function automatic void load(input logic [ADDR_W-1:0] address, input logic [WIDTH-1:0] data);
    g_array.load(address, data);
  endfunction

  // Check that the address is in range
  always_ff @(posedge clk_i) begin
    if (req_i && (int'(addr_i) >= DEPTH)) begin
      $error("[%0t] %m: address %0d out of range", $time, addr_i);
    end
  end
`endif

endmodule
