// CLOCK AND RESET
// Reset falls one step after time zero, before the first clock edge, so the
// asynchronous clear reaches every flop as the level-sensitive pin would.
logic   clk = 1'b0;
logic   rst_n;
longint clock_count = 0;

always #5 clk = ~clk;

initial begin
  rst_n = 1'b1;
  #1 rst_n = 1'b0;
end

always @(posedge clk) begin
  clock_count <= clock_count + 1;
end

task automatic release_reset(int unsigned clocks);
  repeat (clocks) @(negedge clk);
  rst_n = 1'b1;
endtask

// CHECK BOOKKEEPING
int unsigned checks = 0;
int unsigned errors = 0;

function automatic void fail(string message);
  errors++;
  if (errors <= 40) begin
    $display("FAIL at clock %0d: %s", clock_count, message);
  end
endfunction

function automatic void check(bit condition, string message);
  checks++;
  if (!condition) begin
    fail(message);
  end
endfunction

// Order in which one core took its tokens, against the broadcast order.
function automatic void check_token_order(int unsigned row, int unsigned taken[$],
                                          int unsigned order[$]);
  check(taken.size() == order.size(), $sformatf(
        "core %0d took %0d tokens for %0d broadcasts", row, taken.size(), order.size()));
  foreach (taken[index]) begin
    if (index < order.size()) begin
      check(taken[index] == order[index], $sformatf(
            "core %0d took token %0d as number %0d, expected %0d",
            row,
            taken[index],
            index,
            order[index]
            ));
    end
  end
endfunction

// A run that exercised nothing fails, whatever its error count.
task automatic finish_test(string summary, bit exercised);
  $display("%s", summary);
  if (checks == 0 || !exercised) begin
    fail("nothing was checked");
  end
  if (errors == 0) begin
    $display("TEST PASSED (%0d checks)", checks);
  end else begin
    $display("TEST FAILED: %0d of %0d checks failed", errors, checks);
  end
  $finish;
endtask

// WATCHDOG
initial begin
  repeat (WATCHDOG) @(posedge clk);
  $fatal(1, "watchdog: test did not finish in %0d clocks", WATCHDOG);
end
