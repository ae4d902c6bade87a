// RESET TIMING
localparam int unsigned RESET_CLOCKS = 16;
localparam int unsigned SETTLE_CLOCKS = RESET_STAGES + 2;
localparam int unsigned RUN_CLOCKS = 400;

// CLOCK
initial begin
  clk = 1'b0;
  forever #1.5625 clk = ~clk;
end

// CHECKS
// The bench names its unknown outputs in unknown_outputs and prints their
// values in show_outputs.
int unsigned errors = 0;

// Icarus hands $isunknown the stale top bits of the last 32-bit word of an
// expression, so a concatenation that is not a whole number of words can read
// as unknown. Each output is reduced with XOR instead, which gives X when any
// bit is X or Z.
function automatic string unknown_name(input logic parity, input string name);
  string flagged;
  flagged = "";
  if (parity === 1'bx) flagged = {" ", name};
  return flagged;
endfunction

task automatic check_known(input int unsigned cycle);
  string unknown;
  unknown = unknown_outputs();
  if (unknown != "") begin
    errors++;
    if (errors <= 10) begin
      $display("cycle %0d: unknown%s", cycle, unknown);
      show_outputs();
    end
  end
endtask

// RESET, THEN CHECK EVERY CLOCK
initial begin
  rst_n = 1'b0;
  repeat (RESET_CLOCKS) @(posedge clk);
  #0.5 rst_n = 1'b1;
  repeat (SETTLE_CLOCKS) @(posedge clk);
  for (int unsigned cycle = 0; cycle < RUN_CLOCKS; cycle++) begin
    @(negedge clk);
    check_known(cycle);
  end
  if (errors == 0) begin
    $display("gate_reset %0s: 1 passed, 0 failed", UNIT);
  end else begin
    $display("gate_reset %0s: %0d unknown cycles", UNIT, errors);
    $display("gate_reset %0s: 0 passed, 1 failed", UNIT);
  end
  $finish;
end
