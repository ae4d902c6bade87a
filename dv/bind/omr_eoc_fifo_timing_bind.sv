// Checks of the word capacity and the ready of the end-of-column FIFO.
`include "omr_assert.svh"

module omr_eoc_fifo_timing_check
  import omr_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       flush_i,
    input logic       col_valid_i,
    input logic       col_ready_i,
    input logic       beat_valid_i,
    input logic [1:0] beat_words_i,
    input logic       beat_ready_i
);

  localparam int unsigned CAPACITY = 16;

  // WORDS HELD
  // Counted from the transfers at both ports, so the check does not trust
  // the fill register it judges.
  int unsigned words_q;
  int unsigned words_out;
  logic        push;

  assign push = col_valid_i && col_ready_i;

  always_comb begin
    words_out = 0;
    if (beat_valid_i && beat_ready_i) words_out = int'(beat_words_i[0]) + int'(beat_words_i[1]);
  end

  longint unsigned full_clocks;
  longint unsigned full_waits;  // a column word held by the full FIFO

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_q     <= 0;
      full_clocks <= 0;
      full_waits  <= 0;
    end else begin
      if (flush_i) words_q <= 0;
      else words_q <= words_q + int'(push) - words_out;
      if (words_q == CAPACITY) full_clocks <= full_clocks + 1;
      if (col_valid_i && !col_ready_i) full_waits <= full_waits + 1;
    end
  end

  `OMR_ASSERT(a_eoc_capacity, words_q <= CAPACITY, clk_i, rst_ni)
  `OMR_ASSERT(a_eoc_ready, col_ready_i == (words_q < CAPACITY), clk_i, rst_ni)
  `OMR_ASSERT(a_eoc_beat_valid, beat_valid_i == (words_q != 0), clk_i, rst_ni)
  `OMR_COVER(c_eoc_full_wait, col_valid_i && !col_ready_i, clk_i, rst_ni)

  final begin
    if (full_clocks != 0) begin
      $display("%m: %0d clocks with 16 words held, %0d of them with a column word waiting",
               full_clocks, full_waits);
    end
  end

endmodule

bind omr_eoc_fifo omr_eoc_fifo_timing_check u_eoc_fifo_timing_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .col_valid_i (col_valid_i),
    .col_ready_i (col_ready_o),
    .beat_valid_i(beat_valid_o),
    .beat_words_i(beat_o.valid),
    .beat_ready_i(beat_ready_i)
);
