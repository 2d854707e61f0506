// Random check of one single-port wrapper against an array
`timescale 1ns / 1ps

module ram_check_1rw #(
  parameter int unsigned DEPTH = 1024,
  parameter int unsigned WIDTH = 32,
  parameter int unsigned OPS = 4000,
  parameter int unsigned READ_LATENCY = 1,
  parameter bit DEEP_TILES = 1'b0,
  parameter bit FALLING_EDGE_INPUTS = 1'b0,
  localparam int unsigned LOADS = 16,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic        clk_i,
  input  logic        start_i,
  output logic        done_o,
  output int unsigned errors_o
);

  logic              req;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  gk_ram_1rw #(
      .DEPTH              (DEPTH),
      .WIDTH              (WIDTH),
      .READ_LATENCY       (READ_LATENCY),
      .DEEP_TILES         (DEEP_TILES),
      .FALLING_EDGE_INPUTS(FALLING_EDGE_INPUTS)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  logic              op_req;
  logic              op_we;
  logic [ADDR_W-1:0] op_addr;
  logic [ WIDTH-1:0] op_wdata;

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

  // Wait for the next cycle, a little after its rising edge
  task automatic step();
    @(posedge clk_i);
    #0.25;
  endtask

  // Apply the chosen operation early in each cycle
  always @(posedge clk_i) begin
    #0.5;
    req   = op_req;
    we    = op_we;
    addr  = op_addr;
    wdata = op_wdata;
  end

  // Scramble the inputs after each falling edge. A wrapper that launches its macro inputs on the
  // falling edge must ignore them from there on, and any other path to the macros fails here.
  if (FALLING_EDGE_INPUTS) begin : g_scramble
    always @(negedge clk_i) begin
      #0.25;
      req   = 1'($urandom());
      we    = 1'($urandom());
      addr  = ADDR_W'($urandom_range(0, DEPTH - 1));
      wdata = random_row();
    end
  end

  // Compare the data of a read issued READ_LATENCY cycles before
  task automatic compare(input logic [WIDTH-1:0] expected, input int unsigned address,
                         input string phase);
    if (rdata !== expected) begin
      errors_o++;
      if (errors_o <= 5) begin
        $display("ERROR %m %s: row %0d read %h, expected %h", phase, address, rdata, expected);
      end
    end
  endtask

  initial begin
    logic        [WIDTH-1:0] expected      [READ_LATENCY];
    int unsigned             address       [READ_LATENCY];
    bit                      check         [READ_LATENCY];
    logic        [WIDTH-1:0] row;
    logic        [      7:0] field;

    done_o = 1'b0;
    errors_o = 0;
    reads = 0;
    op_req = 1'b0;
    op_we = 1'b0;
    op_addr = '0;
    op_wdata = '0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    wait (start_i);

    // Mix reads, writes and idle cycles, checking every written row that is read
    for (int unsigned k = 0; k < READ_LATENCY; k++) begin
      check[k] = 1'b0;
      expected[k] = '0;
      address[k] = 0;
    end
    for (int unsigned op = 0; op < OPS + READ_LATENCY; op++) begin
      step();
      if (check[READ_LATENCY-1]) begin
        compare(expected[READ_LATENCY-1], address[READ_LATENCY-1], "random");
        reads++;
      end
      for (int unsigned k = READ_LATENCY - 1; k > 0; k--) begin
        check[k] = check[k-1];
        expected[k] = expected[k-1];
        address[k] = address[k-1];
      end
      if (op >= OPS) begin
        op_req = 1'b0;
        check[0] = 1'b0;
        continue;
      end
      op_req = ($urandom_range(0, 4) != 0);
      op_we = ($urandom_range(0, 1) != 0);
      op_addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      op_wdata = random_row();
      check[0] = op_req && !op_we && written[op_addr];
      expected[0] = model[op_addr];
      address[0] = int'(op_addr);
      if (op_req && op_we) begin
        model[op_addr]   = op_wdata;
        written[op_addr] = 1'b1;
      end
    end

    // Update one field of a row by reading it and writing the whole row back
    for (int unsigned op = 0; op < OPS / 8; op++) begin
      int unsigned target;
      target = $urandom_range(0, DEPTH - 1);
      if (!written[target]) begin
        continue;
      end
      step();
      op_req  = 1'b1;
      op_we   = 1'b0;
      op_addr = ADDR_W'(target);
      repeat (READ_LATENCY) step();
      compare(model[target], target, "read-modify-write");
      row = rdata;
      field = row[WIDTH-1-:8] + 8'd1;
      row[WIDTH-1-:8] = field;
      op_we = 1'b1;
      op_wdata = row;
      model[target][WIDTH-1-:8] = field;
      step();
      op_we = 1'b0;
      step();
      op_req = 1'b0;
      repeat (READ_LATENCY - 1) step();
      compare(model[target], target, "read after read-modify-write");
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
      op_req  = 1'b1;
      op_we   = 1'b0;
      op_addr = ADDR_W'(loaded[k]);
      step();
      op_req = 1'b0;
      repeat (READ_LATENCY - 1) step();
      compare(model[loaded[k]], loaded[k], "load");
      reads++;
    end

    $display("ram: %0d x %0d single-port, read latency %0d, %0d reads checked, %0d errors", DEPTH,
             WIDTH, READ_LATENCY, reads, errors_o);
    if (reads < OPS / 8) begin
      errors_o++;
      $display("ERROR %m: only %0d reads checked", reads);
    end
    done_o = 1'b1;
  end

endmodule
