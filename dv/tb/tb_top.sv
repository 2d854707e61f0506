// Gakyid-TM top-level testbench
module tb_top;
  import gk_pkg::*;
  import gk_tests_pkg::*;

  logic clk;

  // Generate the 400 MHz clock
  initial clk = 1'b0;
  always #1250 clk = ~clk;

  gk_tm_if tm_if (.clk(clk));

`ifdef GK_LOOPBACK
  gk_tb_loopback dut (
`else
  gk_tm dut (
`endif
      .clk_i          (clk),
      .rst_ni         (tm_if.rst_n),
      .s_axis_tdata_i (tm_if.s_tdata),
      .s_axis_tkeep_i (tm_if.s_tkeep),
      .s_axis_tlast_i (tm_if.s_tlast),
      .s_axis_tuser_i (tm_if.s_tuser),
      .s_axis_tvalid_i(tm_if.s_tvalid),
      .s_axis_tready_o(tm_if.s_tready),
      .m_axis_tdata_o (tm_if.m_tdata),
      .m_axis_tkeep_o (tm_if.m_tkeep),
      .m_axis_tlast_o (tm_if.m_tlast),
      .m_axis_tuser_o (tm_if.m_tuser),
      .m_axis_tvalid_o(tm_if.m_tvalid),
      .m_axis_tready_i(tm_if.m_tready),
      .credit_valid_i (tm_if.credit_valid),
      .credit_units_i (tm_if.credit_units),
      .psel_i         (tm_if.psel),
      .penable_i      (tm_if.penable),
      .pwrite_i       (tm_if.pwrite),
      .paddr_i        (tm_if.paddr),
      .pwdata_i       (tm_if.pwdata),
      .pstrb_i        (tm_if.pstrb),
      .pprot_i        (tm_if.pprot),
      .prdata_o       (tm_if.prdata),
      .pready_o       (tm_if.pready),
      .pslverr_o      (tm_if.pslverr),
      .irq_o          (tm_if.irq)
  );

  // Run the test named by +TEST
  initial begin
    gk_test_runner runner;
    runner = new(tm_if);
    runner.run();
  end

endmodule
