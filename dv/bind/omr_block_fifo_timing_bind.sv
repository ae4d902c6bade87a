// Checks of the clocks in which blocks enter the block FIFO and lanes take them.
`include "omr_assert.svh"

module omr_block_fifo_timing_check (
    input logic clk_i,
    input logic rst_ni,
    input logic push_valid_i,  // block waiting in the formatter's output register
    input logic push_i,
    input logic pop_ready_i,
    input logic pop_valid_i
);

  // A block is offered from the third clock after the edge that wrote it. A
  // taker that finds nothing in clock Q leaves only blocks written on the
  // edge that ends Q - 2 or later.
  localparam int unsigned LATENCY = 3;
  localparam int unsigned DEPTH = 256;

  longint unsigned clock_q;
  longint unsigned write_clock[$];  // blocks held, oldest first
  logic            pop;
  logic            early_pop;
  logic            missed_block;
  longint unsigned oldest;

  assign pop = pop_valid_i && pop_ready_i;

  always_comb begin
    oldest = (write_clock.size() != 0) ? write_clock[0] : '0;
    early_pop = pop && (write_clock.size() == 0 || clock_q < oldest + LATENCY);
    missed_block = pop_ready_i && !pop_valid_i && write_clock.size() != 0 &&
        clock_q >= oldest + LATENCY;
  end

  longint unsigned pops;
  longint unsigned pops_at_once;
  longint unsigned empty_takes;
  longint unsigned empty_takes_at_limit;  // oldest block written on the edge ending Q - 2

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clock_q              <= 0;
      pops                 <= 0;
      pops_at_once         <= 0;
      empty_takes          <= 0;
      empty_takes_at_limit <= 0;
      write_clock.delete();
    end else begin
      clock_q <= clock_q + 1;
      if (pop) begin
        pops <= pops + 1;
        if (clock_q == oldest + LATENCY) pops_at_once <= pops_at_once + 1;
        void'(write_clock.pop_front());
      end
      if (pop_ready_i && !pop_valid_i) begin
        empty_takes <= empty_takes + 1;
        if (write_clock.size() != 0 && clock_q == oldest + LATENCY - 1) begin
          empty_takes_at_limit <= empty_takes_at_limit + 1;
        end
      end
      if (push_i) write_clock.push_back(clock_q);
    end
  end

  // ROOM
  // A waiting block enters in every clock that starts with fewer than DEPTH
  // blocks held, so after a take from a full FIFO it enters in the next clock.
  // The blocks are counted here instead of taken from write_clock.size(),
  // because the block above pops the queue at the same edge and Verilator
  // gives this block the size after the pop, so a take never finds it full.
  int unsigned held_q;
  logic        full_take_q;  // a lane took from a full FIFO while a block waited
  logic        room;

  assign room = held_q < DEPTH;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q      <= 0;
      full_take_q <= 1'b0;
    end else begin
      held_q      <= held_q + int'(push_i) - int'(pop);
      full_take_q <= pop && !room && push_valid_i;
    end
  end

  // These counts run on through a reset, so a bench that resets with a full
  // FIFO still reports them.
  longint unsigned full_takes = 0;
  int unsigned     most_held = 0;

  always_ff @(posedge clk_i) begin
    if (rst_ni && full_take_q) full_takes <= full_takes + 1;
    if (rst_ni && held_q > most_held) most_held <= held_q;
  end

  `OMR_ASSERT(a_push_room, !push_i || room, clk_i, rst_ni)
  `OMR_ASSERT(a_waiting_block_taken, !(push_valid_i && room) || push_i, clk_i, rst_ni)
  `OMR_ASSERT(a_full_take_refill, !full_take_q || push_i, clk_i, rst_ni)
  `OMR_COVER(c_full_take_refill, full_take_q && push_i, clk_i, rst_ni)

  `OMR_ASSERT(a_take_latency, !early_pop, clk_i, rst_ni)
  `OMR_ASSERT(a_no_missed_block, !missed_block, clk_i, rst_ni)
  `OMR_COVER(c_take_at_once, pop && clock_q == oldest + LATENCY, clk_i, rst_ni)

  final begin
    $display("%m: %0d blocks taken (%0d on the third clock after their write), %0d takes found nothing (%0d with a block written two clocks before)",
             pops, pops_at_once, empty_takes, empty_takes_at_limit);
    $display("%m: at most %0d blocks held, %0d takes from a full FIFO with a block waiting",
             most_held, full_takes);
  end

endmodule

bind omr_block_fifo omr_block_fifo_timing_check u_block_fifo_timing_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(push_valid_i),
    .push_i      (push),
    .pop_ready_i (pop_ready_i),
    .pop_valid_i (pop_valid_o)
);
