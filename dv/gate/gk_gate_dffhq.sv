// Flip-flop with a true output for Verilator
// Synthesis maps flip-flops without reset to this cell. Its PDK model uses UDP tables, which
// the Verilator bench cannot run, and the flow's dff.v covers only the inverting cells.
module DFFHQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  // Store the data
  always_ff @(posedge CLK) begin
    Q <= D;
  end

endmodule
