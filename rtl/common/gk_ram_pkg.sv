// RAM macro selection
package gk_ram_pkg;

`ifndef GK_RAM_FLOP_MAX_BITS
`define GK_RAM_FLOP_MAX_BITS 4096
`endif

  // Arrays above this size are built from macros
  // The proofs raise the limit, because the macro models are far beyond what they can hold.
  localparam int unsigned FLOP_MAX_BITS = `GK_RAM_FLOP_MAX_BITS;

  // One-port fakeram shapes, area in units of 0.01 square micrometres
  localparam int unsigned NUM_RAMS = 4;
  localparam int unsigned RAM_DEPTH[NUM_RAMS] = '{64, 256, 256, 2048};
  localparam int unsigned RAM_WIDTH[NUM_RAMS] = '{256, 256, 32, 39};
  localparam int unsigned RAM_AREA[NUM_RAMS] = '{155610, 279300, 35112, 338698};

  // 1R1W fakeregfile shapes
  localparam int unsigned NUM_REGFILES = 3;
  localparam int unsigned REGFILE_DEPTH[NUM_REGFILES] = '{32, 64, 128};
  localparam int unsigned REGFILE_WIDTH[NUM_REGFILES] = '{46, 64, 64};
  localparam int unsigned REGFILE_AREA[NUM_REGFILES] = '{10214, 23408, 28090};

  // Count the tiles of one array
  function automatic int unsigned tile_count(int unsigned depth, int unsigned width,
                                             int unsigned tile_depth, int unsigned tile_width);
    return ((depth + tile_depth - 1) / tile_depth) * ((width + tile_width - 1) / tile_width);
  endfunction

  // Pick the one-port shape of least total area
  function automatic int unsigned ram_pick(int unsigned depth, int unsigned width);
    int unsigned best;
    int unsigned best_area;
    int unsigned area;
    best = 0;
    best_area = '1;
    for (int unsigned k = 0; k < NUM_RAMS; k++) begin
      area = tile_count(depth, width, RAM_DEPTH[k], RAM_WIDTH[k]) * RAM_AREA[k];
      if (area < best_area) begin
        best = k;
        best_area = area;
      end
    end
    return best;
  endfunction

  // Pick the one-port shape of fewest tile rows, then of least total area
  function automatic int unsigned ram_pick_deep(int unsigned depth, int unsigned width);
    int unsigned best;
    int unsigned best_rows;
    int unsigned best_area;
    int unsigned rows;
    int unsigned area;
    best = 0;
    best_rows = '1;
    best_area = '1;
    for (int unsigned k = 0; k < NUM_RAMS; k++) begin
      rows = (depth + RAM_DEPTH[k] - 1) / RAM_DEPTH[k];
      area = tile_count(depth, width, RAM_DEPTH[k], RAM_WIDTH[k]) * RAM_AREA[k];
      if ((rows < best_rows) || ((rows == best_rows) && (area < best_area))) begin
        best = k;
        best_rows = rows;
        best_area = area;
      end
    end
    return best;
  endfunction

  // Pick the 1R1W shape of least total area
  function automatic int unsigned regfile_pick(int unsigned depth, int unsigned width);
    int unsigned best;
    int unsigned best_area;
    int unsigned area;
    best = 0;
    best_area = '1;
    for (int unsigned k = 0; k < NUM_REGFILES; k++) begin
      area = tile_count(depth, width, REGFILE_DEPTH[k], REGFILE_WIDTH[k]) * REGFILE_AREA[k];
      if (area < best_area) begin
        best = k;
        best_area = area;
      end
    end
    return best;
  endfunction

endpackage
