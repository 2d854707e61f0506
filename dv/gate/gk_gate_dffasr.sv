// Flip-flop with asynchronous reset and set for Verilator
// The UDP tables of the ASAP7 sequential models do not run in Verilator, so the gate-level
// bench uses this model of the cell instead. The other cells come from the PDK.
module DFFASRHQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic RESETN,
    input  logic SETN,
    input  logic CLK
);

  // Hold reset ahead of set, then store the inverted data
  always_ff @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!RESETN) begin
      QN <= 1'b1;
    end else if (!SETN) begin
      QN <= 1'b0;
    end else begin
      QN <= ~D;
    end
  end

endmodule
