// Clocked models of the platform flops that the netlists use, written from their Liberty functions.

// The table primitives of the platform's own models let a chain of these
// flops advance two stages on one clock edge under Verilator 5.052. Benches
// built with Verilator therefore take these models, and Icarus keeps the
// platform's. A netlist with any other sequential cell fails to build.

// Liberty: ff (IQN), next_state !D, preset !RESETN, clear !SETN, both low give IQN low
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= !D;
    end
  end

endmodule

// Liberty: ff (IQ), next_state D
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule
