// Random check of one 1R1W wrapper against an array
`timescale 1ns / 1ps

module ram_check_1r1w #(
  parameter int unsigned DEPTH = 1024,
  parameter int unsigned WIDTH = 32,
  parameter int unsigned OPS = 4000,
  parameter int unsigned ARRAY_BITS = DEPTH * WIDTH,
  parameter bit FALLING_EDGE_DATA = 1'b0,
  localparam int unsigned LOADS = 16,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic        clk_i,
  input  logic        start_i,
  output logic        done_o,
  output int unsigned errors_o
);

  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              ram_rd_en;
  logic [ADDR_W-1:0] ram_rd_addr;
  logic              ram_wr_en;
  logic [ADDR_W-1:0] ram_wr_addr;
  logic [ WIDTH-1:0] ram_wr_data;

  gk_ram_1r1w #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .ARRAY_BITS         (ARRAY_BITS),
      .FALLING_EDGE_DATA(FALLING_EDGE_DATA)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(ram_rd_addr),
      .rd_data_o(rd_data),
      .wr_en_i  (ram_wr_en),
      .wr_addr_i(ram_wr_addr),
      .wr_data_i(ram_wr_data)
  );

  // Apply the chosen operation.
  // A wrapper with falling-edge data gets it early in the cycle and then scrambled addresses
  // and data after the falling edge, which it must ignore. Any other path to the macros fails
  // here.
  if (FALLING_EDGE_DATA) begin : g_apply
    always @(posedge clk_i) begin
      #0.5;
      ram_rd_en   = rd_en;
      ram_rd_addr = rd_addr;
      ram_wr_en   = wr_en;
      ram_wr_addr = wr_addr;
      ram_wr_data = wr_data;
    end

    // Scramble from a generator of its own, so that the draws of the other checks stay the same
    logic [63:0] scramble = 64'h9e37_79b9_7f4a_7c15;

    always @(negedge clk_i) begin
      #0.25;
      for (int unsigned k = 0; k < WIDTH; k += 64) begin
        scramble = scramble ^ (scramble << 13);
        scramble = scramble ^ (scramble >> 7);
        scramble = scramble ^ (scramble << 17);
        ram_wr_data = (ram_wr_data << 64) | WIDTH'(scramble);
      end
      ram_rd_addr = ADDR_W'(scramble[63:32] % DEPTH);
      ram_wr_addr = ADDR_W'(scramble[31:0] % DEPTH);
    end
  end else begin : g_apply
    assign ram_rd_en   = rd_en;
    assign ram_rd_addr = rd_addr;
    assign ram_wr_en   = wr_en;
    assign ram_wr_addr = wr_addr;
    assign ram_wr_data = wr_data;
  end

  logic        [WIDTH-1:0] model  [DEPTH];
  bit                      written[DEPTH];
  int unsigned             reads;
  int unsigned             loaded [LOADS];

  // Draw a random row
  function automatic logic [WIDTH-1:0] random_row();
    logic [WIDTH-1:0] row;
    for (int unsigned k = 0; k < WIDTH; k += 32) begin
      row = (row << 32) | WIDTH'($urandom());
    end
    return row;
  endfunction

  // Wait for the point of the cycle where the next operation is chosen
  task automatic step();
    if (FALLING_EDGE_DATA) begin
      @(posedge clk_i);
      #0.25;
    end else begin
      @(negedge clk_i);
    end
  endtask

  // Compare the read data of the cycle before
  task automatic compare(input logic [WIDTH-1:0] expected, input int unsigned address,
                         input string phase);
    if (rd_data !== expected) begin
      errors_o++;
      if (errors_o <= 5) begin
        $display("ERROR %m %s: row %0d read %h, expected %h", phase, address, rd_data, expected);
      end
    end
  endtask

  initial begin
    logic        [WIDTH-1:0] expected;
    int unsigned             address;
    bit                      check;
    logic        [WIDTH-1:0] row;
    logic        [      7:0] field;

    done_o = 1'b0;
    errors_o = 0;
    reads = 0;
    rd_en = 1'b0;
    wr_en = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    wr_data = '0;
    wait (start_i);

    // Mix reads and writes on distinct rows, checking every written row that is read
    check = 1'b0;
    expected = '0;
    address = 0;
    for (int unsigned op = 0; op < OPS; op++) begin
      step();
      if (check) begin
        compare(expected, address, "random");
        reads++;
      end
      wr_en   = ($urandom_range(0, 3) != 0);
      wr_addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      wr_data = random_row();
      rd_en   = ($urandom_range(0, 1) != 0);
      rd_addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      if (rd_en && wr_en && (rd_addr == wr_addr)) begin
        rd_en = 1'b0;
      end
      check = rd_en && written[rd_addr];
      expected = model[rd_addr];
      address = int'(rd_addr);
      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1'b1;
      end
    end
    step();
    if (check) begin
      compare(expected, address, "random");
      reads++;
    end
    rd_en = 1'b0;
    wr_en = 1'b0;

    // Update one field of a row by reading it and writing the whole row back
    for (int unsigned op = 0; op < OPS / 8; op++) begin
      address = $urandom_range(0, DEPTH - 1);
      if (!written[address]) begin
        continue;
      end
      step();
      rd_en   = 1'b1;
      rd_addr = ADDR_W'(address);
      step();
      rd_en = 1'b0;
      compare(model[address], address, "read-modify-write");
      row = rd_data;
      field = row[7:0] + 8'd1;
      row[7:0] = field;
      wr_en = 1'b1;
      wr_addr = ADDR_W'(address);
      wr_data = row;
      model[address][7:0] = field;
      step();
      wr_en   = 1'b0;
      rd_en   = 1'b1;
      rd_addr = ADDR_W'(address);
      step();
      rd_en = 1'b0;
      compare(model[address], address, "read after read-modify-write");
      reads += 2;
    end

    // Preset rows in one time step through the simulation load, then read them back
    step();
    for (int unsigned k = 0; k < LOADS; k++) begin
      loaded[k] = $urandom_range(0, DEPTH - 1);
      row = random_row();
      u_ram.load(ADDR_W'(loaded[k]), row);
      model[loaded[k]] = row;
    end
    for (int unsigned k = 0; k < LOADS; k++) begin
      step();
      rd_en   = 1'b1;
      rd_addr = ADDR_W'(loaded[k]);
      step();
      rd_en = 1'b0;
      compare(model[loaded[k]], loaded[k], "load");
      reads++;
    end

    $display("ram: %0d x %0d 1R1W, %0d reads checked, %0d errors", DEPTH, WIDTH, reads, errors_o);
    if (reads < OPS / 4) begin
      errors_o++;
      $display("ERROR %m: only %0d reads checked", reads);
    end
    done_o = 1'b1;
  end

endmodule
