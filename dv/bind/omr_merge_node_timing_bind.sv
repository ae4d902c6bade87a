// Checks of the beat capacity of a merge node and of the clocks in which it takes its inputs.
`include "omr_assert.svh"

module omr_merge_node_timing_check
  import omr_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       flush_i,
    input logic       left_valid_i,
    input tree_beat_t left_i,
    input logic       left_ready_i,
    input logic       right_valid_i,
    input tree_beat_t right_i,
    input logic       right_ready_i,
    input logic       out_valid_i,
    input logic       out_ready_i
);

  localparam int unsigned CAPACITY = 2;

  // BEATS HELD AND INPUT SERVED
  // Both follow from the port transfers alone. A left token of a tag moves
  // the node to its right input, and the right token moves it back.
  int unsigned beats_q;
  logic        right_phase_q;
  logic        left_take;
  logic        right_take;
  logic        left_lone_token;
  logic        left_token;
  logic        right_token;
  logic        push;
  logic        room;

  assign left_take       = left_valid_i && left_ready_i;
  assign right_take      = right_valid_i && right_ready_i;
  assign left_lone_token = left_i.valid[0] && left_i.word[0].token;
  assign left_token      = left_lone_token || (left_i.valid[1] && left_i.word[1].token);
  assign right_token     = (right_i.valid[0] && right_i.word[0].token) ||
      (right_i.valid[1] && right_i.word[1].token);
  assign push            = (left_take && !left_lone_token) || right_take;
  assign room            = beats_q < CAPACITY;

  longint unsigned full_clocks;
  longint unsigned beats_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_q       <= 0;
      right_phase_q <= 1'b0;
      full_clocks   <= 0;
      beats_taken   <= 0;
    end else begin
      if (flush_i) begin
        beats_q       <= 0;
        right_phase_q <= 1'b0;
      end else begin
        beats_q <= beats_q + int'(push) - int'(out_valid_i && out_ready_i);
        if (right_take && right_token) right_phase_q <= 1'b0;
        else if (left_take && left_token) right_phase_q <= 1'b1;
      end
      if (!room) full_clocks <= full_clocks + 1;
      if (push) beats_taken <= beats_taken + 1;
    end
  end

  // A node takes the beat of the input it serves in every clock that starts
  // with room, and a lone left token without room.
  logic left_due;
  logic right_due;

  assign left_due  = !right_phase_q && left_valid_i && (left_lone_token || room);
  assign right_due = right_valid_i && room && (right_phase_q || (left_valid_i && left_lone_token));

  `OMR_ASSERT(a_node_capacity, beats_q <= CAPACITY, clk_i, rst_ni)
  `OMR_ASSERT(a_node_out_valid, out_valid_i == (beats_q != 0), clk_i, rst_ni)
  `OMR_ASSERT(a_node_room, !push || room, clk_i, rst_ni)
  `OMR_ASSERT(a_node_left_taken, !left_due || left_take, clk_i, rst_ni)
  `OMR_ASSERT(a_node_right_taken, !right_due || right_take, clk_i, rst_ni)
  `OMR_ASSERT(a_node_served, !(left_take && right_phase_q) &&
                             !(right_take && !right_phase_q && !(left_take && left_lone_token)),
              clk_i, rst_ni)
  `OMR_COVER(c_node_full_wait, !room && (left_valid_i || right_valid_i), clk_i, rst_ni)

  final begin
    if (full_clocks != 0) begin
      $display("%m: %0d beats taken, %0d clocks with two beats held", beats_taken, full_clocks);
    end
  end

endmodule

bind omr_merge_node omr_merge_node_timing_check u_merge_node_timing_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_i      (flush_i),
    .left_valid_i (left_valid_i),
    .left_i       (left_i),
    .left_ready_i (left_ready_o),
    .right_valid_i(right_valid_i),
    .right_i      (right_i),
    .right_ready_i(right_ready_o),
    .out_valid_i  (out_valid_o),
    .out_ready_i  (out_ready_i)
);
