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

// STAGE MODEL
// The words in a column stage are counted from those that entered and left
// it. The stage shows ready upstream, for a record or a token alike, while its
// core holds no token and fewer than two words are inside. What the stage
// above offers must not change that ready.
typedef struct {
  int unsigned words;
  int unsigned seen[3][2];  // [nothing, record, token offered][ready]
} stage_t;

function automatic stage_t stage_step(stage_t state, int unsigned row, bit holds, bit up_valid,
                                      bit up_token, bit up_ready, bit own_valid, bit own_ready,
                                      bit down_valid, bit down_ready, bit flush);
  bit          room;
  bit          entered;
  int unsigned offer;
  string       offered;
  room = state.words < 2;
  offer = !up_valid ? 0 : up_token ? 2 : 1;
  case (offer)
    0: offered = "nothing";
    1: offered = "a record";
    default: offered = "a token";
  endcase
  check(up_ready == (!holds && room), $sformatf(
        "core %0d shows ready %b upstream with a token held %b, %0d words in its stage and %s offered",
        row,
        up_ready,
        holds,
        state.words,
        offered
        ));
  check(own_ready == (holds && room), $sformatf(
        "core %0d own ready %b with a token held %b and %0d words in its stage",
        row,
        own_ready,
        holds,
        state.words
        ));
  check(down_valid == (state.words != 0), $sformatf(
        "core %0d stage offers valid %b with %0d words inside", row, down_valid, state.words));
  state.seen[offer][up_ready]++;

  entered = room && (holds ? own_valid : up_valid && !up_token);
  if (entered) begin
    state.words++;
  end
  if (down_valid && down_ready && state.words != 0) begin
    state.words--;
  end
  if (flush) begin
    state.words = 0;
  end
  return state;
endfunction

// HAND-OVER MODEL
// A core takes an offered token while it holds none and its stage has room.
// A token offered while the core holds another waits. If the held token
// leaves in clock f, the waiting one is taken in f + 1 when the stage has
// room then, or else in the first later clock with room, and that take
// counts as a hand-over.
typedef struct {
  bit          holds;
  bit          waiting;
  longint      left_at;
  int unsigned blocked;     // clocks since the leave without room
  int unsigned handovers;
  int unsigned late;        // hand-overs that waited for room past f + 1
  int unsigned room_waits;  // clocks a token waited at a free core for room alone
} handover_t;

function automatic handover_t handover_step(handover_t state, int unsigned row, bit offered,
                                            bit take, bit leaves, bit room, bit flush);
  if (offered || take) begin
    check(take == (offered && !state.holds && room), $sformatf(
          "core %0d take %b with a token offered %b, one held %b and stage room %b",
          row,
          take,
          offered,
          state.holds,
          room
          ));
  end
  if (state.waiting) begin
    check(offered, $sformatf("core %0d lost a waiting token before taking it", row));
  end
  if (state.waiting && !state.holds && !take) begin
    state.blocked++;
  end
  if (offered && !state.holds && !state.waiting && !room) begin
    state.room_waits++;
  end
  if (take && state.waiting) begin
    check(clock_count == state.left_at + 1 + state.blocked, $sformatf(
          "core %0d took a waiting token %0d clocks after the held one left, %0d of them without room",
          row,
          clock_count - state.left_at,
          state.blocked
          ));
    state.handovers++;
    state.late += state.blocked != 0;
  end
  if (offered && state.holds) begin
    state.waiting = 1'b1;
  end
  if (take) begin
    state.holds   = 1'b1;
    state.waiting = 1'b0;
    state.blocked = 0;
  end else if (leaves) begin
    state.holds   = 1'b0;
    state.left_at = clock_count;
    state.blocked = 0;
  end
  if (flush) begin
    state.holds   = 1'b0;
    state.waiting = 1'b0;
    state.blocked = 0;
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
