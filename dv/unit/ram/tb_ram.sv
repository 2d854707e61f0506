// RAM wrapper unit testbench
`timescale 1ns / 1ps

module tb_ram;

  localparam int unsigned NUM_CHECKS = 16;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;

  logic                         clk;
  logic                         start;
  logic        [NUM_CHECKS-1:0] done;
  int unsigned                  errors[NUM_CHECKS];
  string                        names [NUM_CHECKS];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Macro shapes in depth and width, with partial last tiles
  ram_check_1r1w #(
      .DEPTH(1000),
      .WIDTH(59)
  ) u_regfile_deep (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  ram_check_1r1w #(
      .DEPTH(16),
      .WIDTH(512)
  ) u_regfile_shallow (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  ram_check_1r1w #(
      .DEPTH(64),
      .WIDTH(1245)
  ) u_regfile_wide (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  ram_check_1rw #(
      .DEPTH(2048),
      .WIDTH(1024)
  ) u_ram_buffer (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[3]),
      .errors_o(errors[3])
  );

  ram_check_1rw #(
      .DEPTH(300),
      .WIDTH(70)
  ) u_ram_narrow (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[4]),
      .errors_o(errors[4])
  );

  ram_check_1rw #(
      .DEPTH(5000),
      .WIDTH(39)
  ) u_ram_tall (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[5]),
      .errors_o(errors[5])
  );

  // Flop arrays at and below the macro threshold
  ram_check_1r1w #(
      .DEPTH(10),
      .WIDTH(146)
  ) u_flops_1r1w (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[6]),
      .errors_o(errors[6])
  );

  ram_check_1rw #(
      .DEPTH(128),
      .WIDTH(32)
  ) u_flops_1rw (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[7]),
      .errors_o(errors[7])
  );

  // Banks of one array split over several wrappers, each below the flop limit on its own
  ram_check_1r1w #(
      .DEPTH     (128),
      .WIDTH     (52),
      .ARRAY_BITS(106_496)
  ) u_regfile_split_deep (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[8]),
      .errors_o(errors[8])
  );

  ram_check_1r1w #(
      .DEPTH     (16),
      .WIDTH     (40),
      .ARRAY_BITS(10_240)
  ) u_regfile_split_short (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[9]),
      .errors_o(errors[9])
  );

  // Two-cycle reads, as the packet buffer uses them
  ram_check_1rw #(
      .DEPTH       (2048),
      .WIDTH       (1024),
      .READ_LATENCY(2)
  ) u_ram_buffer_two_cycle (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[10]),
      .errors_o(errors[10])
  );

  ram_check_1rw #(
      .DEPTH       (128),
      .WIDTH       (32),
      .READ_LATENCY(2)
  ) u_flops_1rw_two_cycle (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[11]),
      .errors_o(errors[11])
  );

  // Deep tiles with falling-edge macro inputs, as the packet buffer uses them
  ram_check_1rw #(
      .DEPTH              (2048),
      .WIDTH              (1024),
      .READ_LATENCY       (2),
      .DEEP_TILES         (1'b1),
      .FALLING_EDGE_INPUTS(1'b1)
  ) u_ram_buffer_deep (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[12]),
      .errors_o(errors[12])
  );

  ram_check_1rw #(
      .DEPTH              (5000),
      .WIDTH              (80),
      .READ_LATENCY       (2),
      .DEEP_TILES         (1'b1),
      .FALLING_EDGE_INPUTS(1'b1)
  ) u_ram_deep_partial (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[13]),
      .errors_o(errors[13])
  );

  // Falling-edge addresses and data of a 1R1W wrapper, as the ingress row staging uses them
  ram_check_1r1w #(
      .DEPTH            (16),
      .WIDTH            (512),
      .FALLING_EDGE_DATA(1'b1)
  ) u_regfile_shallow_falling (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[14]),
      .errors_o(errors[14])
  );

  ram_check_1r1w #(
      .DEPTH            (1000),
      .WIDTH            (59),
      .FALLING_EDGE_DATA(1'b1)
  ) u_regfile_deep_falling (
      .clk_i   (clk),
      .start_i (start),
      .done_o  (done[15]),
      .errors_o(errors[15])
  );

  // Name the checks
  initial begin
    names = '{
        "regfile 1000x59",
        "regfile 16x512",
        "regfile 64x1245",
        "fakeram 2048x1024",
        "fakeram 300x70",
        "fakeram 5000x39",
        "flops 10x146",
        "flops 128x32",
        "regfile 128x52 of a split array",
        "regfile 16x40 of a split array",
        "fakeram 2048x1024, two-cycle read",
        "flops 128x32, two-cycle read",
        "fakeram 2048x1024, deep tiles, falling-edge inputs",
        "fakeram 5000x80, deep tiles, falling-edge inputs",
        "regfile 16x512, falling-edge data",
        "regfile 1000x59, falling-edge data"
    };
  end

  // Compare each macro choice with the least-area tiling worked out from the LEF sizes
  function automatic int unsigned shape_errors();
    int unsigned count;
    count = 0;
    if (u_regfile_deep.u_ram.g_array.SHAPE != 2 || u_regfile_deep.u_ram.g_array.ROWS != 8) count++;
    if (u_regfile_shallow.u_ram.g_array.SHAPE != 0 || u_regfile_shallow.u_ram.g_array.COLUMNS != 12)
      count++;
    if (u_regfile_wide.u_ram.g_array.SHAPE != 1 || u_regfile_wide.u_ram.g_array.COLUMNS != 20)
      count++;
    if (u_ram_buffer.u_ram.g_array.SHAPE != 1 || u_ram_buffer.u_ram.g_array.ROWS != 8 ||
        u_ram_buffer.u_ram.g_array.COLUMNS != 4)
      count++;
    if (u_ram_narrow.u_ram.g_array.SHAPE != 2 || u_ram_narrow.u_ram.g_array.ROWS != 2 ||
        u_ram_narrow.u_ram.g_array.COLUMNS != 3)
      count++;
    if (u_ram_tall.u_ram.g_array.SHAPE != 3 || u_ram_tall.u_ram.g_array.ROWS != 3) count++;
    if (u_regfile_split_deep.u_ram.g_array.SHAPE != 2 ||
        u_regfile_split_deep.u_ram.g_array.ROWS != 1 || u_regfile_split_deep.u_ram.g_array.COLUMNS != 1)
      count++;
    if (u_regfile_split_short.u_ram.g_array.SHAPE != 0 ||
        u_regfile_split_short.u_ram.g_array.ROWS != 1 ||
        u_regfile_split_short.u_ram.g_array.COLUMNS != 1)
      count++;
    if (u_ram_buffer_deep.u_ram.g_array.SHAPE != 3 || u_ram_buffer_deep.u_ram.g_array.ROWS != 1 ||
        u_ram_buffer_deep.u_ram.g_array.COLUMNS != 27)
      count++;
    if (u_ram_deep_partial.u_ram.g_array.SHAPE != 3 ||
        u_ram_deep_partial.u_ram.g_array.ROWS != 3 || u_ram_deep_partial.u_ram.g_array.COLUMNS != 3)
      count++;

    // Check the packet buffer at the mid and default builds and the shadow copy of gk_csr
    if (gk_ram_pkg::ram_pick_deep(8192, 1024) != 3) count++;
    if (gk_ram_pkg::ram_pick_deep(16384, 1024) != 3) count++;
    if (gk_ram_pkg::ram_pick(2048, 25) != 2) count++;
    return count;
  endfunction

  // Run every check, then count the results
  initial begin
    int unsigned passed;
    int unsigned failed;

    start = 1'b0;
    repeat (4) @(posedge clk);
    start = 1'b1;
    wait (&done);
    passed = 0;
    failed = 0;
    if (shape_errors() == 0) begin
      passed++;
      $display("PASS macro choice");
    end else begin
      failed++;
      $display("FAIL macro choice: %0d arrays tiled from other shapes", shape_errors());
    end
    for (int unsigned k = 0; k < NUM_CHECKS; k++) begin
      if (errors[k] == 0) begin
        passed++;
        $display("PASS %s", names[k]);
      end else begin
        failed++;
        $display("FAIL %s: %0d errors", names[k], errors[k]);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop a run that hangs
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("ERROR watchdog after %0d cycles", WATCHDOG_CYCLES);
    $display("0 passed, %0d failed", NUM_CHECKS);
    $finish;
  end

endmodule
