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

// HAND-OVER MODEL
// A core takes an offered token only while it holds none. A token offered
// while the core holds another is taken in the clock after the held token
// leaves, and that take counts as a hand-over.
typedef struct {
  bit          holds;
  bit          waiting;
  longint      left_at;
  int unsigned handovers;
} handover_t;

function automatic handover_t handover_step(handover_t state, int unsigned row, bit offered,
                                            bit take, bit leaves, bit flush);
  if (offered || take) begin
    check(
        take == (offered && !state.holds), $sformatf(
        "core %0d take %b with a token offered %b and one held %b", row, take, offered, state.holds
        ));
  end
  if (take && state.waiting) begin
    check(clock_count == state.left_at + 1, $sformatf(
          "core %0d took a waiting token %0d clocks after the held one left",
          row,
          clock_count - state.left_at
          ));
    state.handovers++;
  end
  if (offered && state.holds) begin
    state.waiting = 1'b1;
  end
  if (take) begin
    state.holds   = 1'b1;
    state.waiting = 1'b0;
  end else if (leaves) begin
    state.holds   = 1'b0;
    state.left_at = clock_count;
  end
  if (flush) begin
    state.holds   = 1'b0;
    state.waiting = 1'b0;
  end
  return state;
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
