// Random check of one 1R1W wrapper against an array
module ram_check_1r1w #(
  parameter int unsigned DEPTH = 1024,
  parameter int unsigned WIDTH = 32,
  parameter int unsigned OPS = 4000,
  parameter int unsigned ARRAY_BITS = DEPTH * WIDTH,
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

  gk_ram_1r1w #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .ARRAY_BITS(ARRAY_BITS)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data)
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
      @(negedge clk_i);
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
    @(negedge clk_i);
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
      @(negedge clk_i);
      rd_en   = 1'b1;
      rd_addr = ADDR_W'(address);
      @(negedge clk_i);
      rd_en = 1'b0;
      compare(model[address], address, "read-modify-write");
      row = rd_data;
      field = row[7:0] + 8'd1;
      row[7:0] = field;
      wr_en = 1'b1;
      wr_addr = ADDR_W'(address);
      wr_data = row;
      model[address][7:0] = field;
      @(negedge clk_i);
      wr_en   = 1'b0;
      rd_en   = 1'b1;
      rd_addr = ADDR_W'(address);
      @(negedge clk_i);
      rd_en = 1'b0;
      compare(model[address], address, "read after read-modify-write");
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
      rd_en   = 1'b1;
      rd_addr = ADDR_W'(loaded[k]);
      @(negedge clk_i);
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
