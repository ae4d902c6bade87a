// Checks at the ports of every core row that a core reads in the first clock its column allows.
`include "omr_assert.svh"

module omr_column_timing_check
  import omr_pkg::*;
#(
    parameter int unsigned CORE_ROWS = 48
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      flush_i,     // spine tap, the cores act one clock later
    input logic      [CORE_ROWS:0]   bus_valid_i, // index r enters core row r
    input col_word_t [CORE_ROWS:0]   bus_word_i,
    input logic      [CORE_ROWS:0]   bus_ready_i
);

  // A core emits its first word in the clock after its take, and the next
  // one in the clock in which the word before it is first offered. That
  // anchor clock a is followed by the offer in a + 1 unless the stage refused
  // a word in a - 1 or a, or the entry waits for its codes. The latency
  // exceeds the longest ToT count, so only a stale record waits.
  localparam int unsigned OFFER_DELAY = 1;
  localparam int unsigned SETTLE = 3;  // clocks after a flush at the tap

  longint unsigned clock_q;
  int unsigned     settle_q;
  logic            active;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clock_q  <= 0;
      settle_q <= SETTLE;
    end else begin
      clock_q  <= clock_q + 1;
      settle_q <= flush_i ? SETTLE : (settle_q != 0 ? settle_q - 1 : 0);
    end
  end

  assign active = !flush_i && settle_q == 0;

  // PORT EVENTS OF EVERY CORE ROW
  logic [CORE_ROWS-1:0] take;       // token taken at the upper port
  logic [CORE_ROWS-1:0] refused;    // a word offered below and not taken
  logic [CORE_ROWS-1:0] refused_q;
  logic [CORE_ROWS-1:0] refused_qq;
  logic [CORE_ROWS-1:0] shown;      // a word offered below for the first clock
  logic [CORE_ROWS-1:0] token_shown;
  logic [CORE_ROWS-1:0] pending_q;  // token taken and own token not yet offered
  logic [CORE_ROWS-1:0] pending;
  longint unsigned      anchor_q  [CORE_ROWS];

  always_comb begin
    for (int row = 0; row < CORE_ROWS; row++) begin
      take[row]        = bus_valid_i[row] && bus_word_i[row].token && bus_ready_i[row];
      refused[row]     = bus_valid_i[row+1] && !bus_ready_i[row+1];
      shown[row]       = bus_valid_i[row+1] && !refused_q[row];
      token_shown[row] = shown[row] && bus_word_i[row+1].token;
      pending[row]     = pending_q[row] && !token_shown[row];
    end
  end

  // READY
  // A stage shows no ready only while its core holds a token or its skid
  // buffer is full, and the skid buffer fills only behind a refused word.
  logic [CORE_ROWS-1:0] ready_wrong;

  always_comb begin
    for (int row = 0; row < CORE_ROWS; row++) begin
      ready_wrong[row] = active && !bus_ready_i[row] && !pending[row] && !refused_q[row];
    end
  end

  // WORDS OF A HELD TOKEN
  // A word that is due and not shown is judged when it comes, because only
  // then does its stale flag show whether its entry had to wait.
  logic [CORE_ROWS-1:0] due;
  logic [CORE_ROWS-1:0] missed_q;
  logic [CORE_ROWS-1:0] word_early;
  logic [CORE_ROWS-1:0] word_late;

  always_comb begin
    for (int row = 0; row < CORE_ROWS; row++) begin
      due[row] = active && pending_q[row] && clock_q == anchor_q[row] + OFFER_DELAY &&
          !refused_qq[row] && !refused_q[row];
      word_early[row] = active && pending_q[row] && shown[row] &&
          clock_q < anchor_q[row] + OFFER_DELAY;
      word_late[row] = active && pending_q[row] && shown[row] && missed_q[row] &&
          (bus_word_i[row+1].token || !bus_word_i[row+1].stale);
    end
  end

  longint unsigned takes;
  longint unsigned words_due;
  longint unsigned words_missed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q    <= '0;
      refused_qq   <= '0;
      pending_q    <= '0;
      missed_q     <= '0;
      takes        <= 0;
      words_due    <= 0;
      words_missed <= 0;
      for (int row = 0; row < CORE_ROWS; row++) anchor_q[row] <= 0;
    end else if (!active) begin
      refused_q  <= '0;
      refused_qq <= '0;
      pending_q  <= '0;
      missed_q   <= '0;
    end else begin
      refused_q  <= refused;
      refused_qq <= refused_q;
      for (int row = 0; row < CORE_ROWS; row++) begin
        if (take[row]) begin
          pending_q[row] <= 1'b1;
          missed_q[row]  <= 1'b0;
          anchor_q[row]  <= clock_q + 1;
        end else if (pending_q[row] && shown[row]) begin
          anchor_q[row] <= clock_q;
          missed_q[row] <= 1'b0;
          if (token_shown[row]) pending_q[row] <= 1'b0;
        end else if (due[row]) begin
          missed_q[row] <= 1'b1;
        end
      end
      takes        <= takes + $countones(take);
      words_due    <= words_due + $countones(due);
      words_missed <= words_missed + $countones(due & ~shown);
    end
  end

  `OMR_ASSERT(a_stage_ready_cause, ready_wrong == '0, clk_i, rst_ni)
  `OMR_ASSERT(a_word_not_early, word_early == '0, clk_i, rst_ni)
  `OMR_ASSERT(a_word_at_once, word_late == '0, clk_i, rst_ni)
  `OMR_COVER(c_word_due, (due & shown) != '0, clk_i, rst_ni)

  final begin
    $display("%m: %0d tokens taken, %0d words due in the first clock allowed (%0d of them stale records that came later)",
             takes, words_due, words_missed);
  end

endmodule

bind omr_column omr_column_timing_check #(
    .CORE_ROWS(CORE_ROWS)
) u_column_timing_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .flush_i    (tap[0].flush),
    .bus_valid_i(bus_valid),
    .bus_word_i (bus_word),
    .bus_ready_i(bus_ready)
);
