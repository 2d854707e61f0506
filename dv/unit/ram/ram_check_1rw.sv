// Random check of one single-port wrapper against an array
module ram_check_1rw #(
  parameter int unsigned DEPTH = 1024,
  parameter int unsigned WIDTH = 32,
  parameter int unsigned OPS = 4000,
  parameter int unsigned READ_LATENCY = 1,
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
      .DEPTH       (DEPTH),
      .WIDTH       (WIDTH),
      .READ_LATENCY(READ_LATENCY)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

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
      @(negedge clk_i);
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
        req = 1'b0;
        check[0] = 1'b0;
        continue;
      end
      req = ($urandom_range(0, 4) != 0);
      we = ($urandom_range(0, 1) != 0);
      addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      wdata = random_row();
      check[0] = req && !we && written[addr];
      expected[0] = model[addr];
      address[0] = int'(addr);
      if (req && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end
    end

    // Update one field of a row by reading it and writing the whole row back
    for (int unsigned op = 0; op < OPS / 8; op++) begin
      int unsigned target;
      target = $urandom_range(0, DEPTH - 1);
      if (!written[target]) begin
        continue;
      end
      @(negedge clk_i);
      req  = 1'b1;
      we   = 1'b0;
      addr = ADDR_W'(target);
      repeat (READ_LATENCY) @(negedge clk_i);
      compare(model[target], target, "read-modify-write");
      row = rdata;
      field = row[WIDTH-1-:8] + 8'd1;
      row[WIDTH-1-:8] = field;
      we = 1'b1;
      wdata = row;
      model[target][WIDTH-1-:8] = field;
      @(negedge clk_i);
      we = 1'b0;
      @(negedge clk_i);
      req = 1'b0;
      repeat (READ_LATENCY - 1) @(negedge clk_i);
      compare(model[target], target, "read after read-modify-write");
      reads += 2;
    end

    // Preset rows in one time step through the simulation load, then read them back
    @(negedge clk_i);
    for (int unsigned k = 0; k < LOADS; k++) begin
      loaded[k] = $urandom_range(0, DEPTH - 1);
      row = random_row();
      u_ram.load(ADDR_W'(loaded[k]), row);
      model[loaded[k]] = row;
    end
    for (int unsigned k = 0; k < LOADS; k++) begin
      @(negedge clk_i);
      req  = 1'b1;
      we   = 1'b0;
      addr = ADDR_W'(loaded[k]);
      @(negedge clk_i);
      req = 1'b0;
      repeat (READ_LATENCY - 1) @(negedge clk_i);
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
