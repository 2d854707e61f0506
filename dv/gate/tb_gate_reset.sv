// Gate-level reset check from unknown state
`timescale 1ps / 1ps
module tb_gate_reset;
  import gk_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned RUN_CYCLES = 2000;

  logic                      clk;
  logic                      rst_n;
  logic [DATA_W-1:0]         s_tdata;
  logic [KEEP_W-1:0]         s_tkeep;
  logic                      s_tlast;
  logic [TUSER_IN_W-1:0]     s_tuser;
  logic                      s_tvalid;
  logic                      s_tready;
  logic [DATA_W-1:0]         m_tdata;
  logic [KEEP_W-1:0]         m_tkeep;
  logic                      m_tlast;
  logic [TUSER_OUT_W-1:0]    m_tuser;
  logic                      m_tvalid;
  logic                      m_tready;
  logic                      credit_valid;
  logic [CREDIT_UNITS_W-1:0] credit_units;
  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic [APB_ADDR_W-1:0]     paddr;
  logic [APB_DATA_W-1:0]     pwdata;
  logic [3:0]                pstrb;
  logic [2:0]                pprot;
  logic [APB_DATA_W-1:0]     prdata;
  logic                      pready;
  logic                      pslverr;
  logic                      irq;
  logic [CREDIT_CNT_W-1:0]    credit;
  int unsigned               errors;

  gk_tm dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tdata_i (s_tdata),
      .s_axis_tkeep_i (s_tkeep),
      .s_axis_tlast_i (s_tlast),
      .s_axis_tuser_i (s_tuser),
      .s_axis_tvalid_i(s_tvalid),
      .s_axis_tready_o(s_tready),
      .m_axis_tdata_o (m_tdata),
      .m_axis_tkeep_o (m_tkeep),
      .m_axis_tlast_o (m_tlast),
      .m_axis_tuser_o (m_tuser),
      .m_axis_tvalid_o(m_tvalid),
      .m_axis_tready_i(m_tready),
      .credit_valid_i (credit_valid),
      .credit_units_i (credit_units),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (irq)
  );

  // Read the egress credit counter from its flip-flops
  `include "gate_credit.svh"

  // Generate the 400 MHz clock
  initial clk = 1'b0;
  always #1250 clk = ~clk;

  // Check every control output and the credit counter.
  // The outputs are copied into one vector first, because Icarus 13 sometimes reports a
  // concatenation of known bits as unknown when $isunknown is given it directly.
  task automatic check_known(input int unsigned cycle);
    logic [4:0] controls;
    controls = {s_tready, m_tvalid, pready, pslverr, irq};
    if ($isunknown(controls)) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR cycle %0d: tready %b tvalid %b pready %b pslverr %b irq %b", cycle,
                 s_tready, m_tvalid, pready, pslverr, irq);
      end
    end
    if ($isunknown(credit)) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR cycle %0d: credit counter %b", cycle, credit);
      end
    end
  endtask

  // Hold reset from unknown state, release it and watch the outputs
  initial begin
    errors = 0;
    rst_n = 1'b0;
    s_tdata = '0;
    s_tkeep = '0;
    s_tlast = 1'b0;
    s_tuser = '0;
    s_tvalid = 1'b0;
    m_tready = 1'b1;
    credit_valid = 1'b0;
    credit_units = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    $display("gate: reset held for %0d cycles from unknown state", RESET_CYCLES);
    repeat (RESET_CYCLES) @(negedge clk);
    check_known(0);
    rst_n = 1'b1;
    $display("gate: reset released, watching %0d cycles", RUN_CYCLES);
    for (int unsigned cycle = 1; cycle <= RUN_CYCLES; cycle++) begin
      @(negedge clk);
      check_known(cycle);
      if (cycle % 500 == 0) begin
        $display("gate: cycle %0d, %0d errors", cycle, errors);
        $fflush();
      end
    end
    if (errors == 0) begin
      $display("TEST gate_reset PASSED");
    end else begin
      $display("TEST gate_reset FAILED with %0d unknown outputs", errors);
    end
    $finish;
  end

endmodule
