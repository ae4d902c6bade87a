// Clock-by-clock checks of the event builder steps from descriptor to tag release.
`include "omr_assert.svh"

module omr_builder_timing_check
  import omr_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 desc_valid_i,
    input logic                 take_desc_i,
    input logic                 desc_empty_i,
    input logic                 push_valid_i,
    input logic                 push_ready_i,
    input evt_kind_e            push_kind_i,
    input logic                 push_timeout_i,
    input logic                 idle_i,           // builder waits for a descriptor
    input logic                 trailer_state_i,  // builder owes a trailer
    input logic                 token_taken_i,    // root beat with the event's token taken
    input logic                 has_tag_i,
    input logic     [TAG_W-1:0] tag_i,
    input logic                 release_valid_i,
    input logic     [TAG_W-1:0] release_tag_i
);

  // STEPS
  logic trailer_push;
  logic header_push;
  logic token_seen_q;
  logic trailer_push_q;
  logic token_taken_q;
  logic empty_take_q;

  assign trailer_push = push_valid_i && push_kind_i == EVT_TRAILER;
  assign header_push  = push_valid_i && push_kind_i == EVT_HEADER;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_seen_q   <= 1'b0;
      trailer_push_q <= 1'b0;
      token_taken_q  <= 1'b0;
      empty_take_q   <= 1'b0;
    end else begin
      if (take_desc_i) begin
        token_seen_q <= 1'b0;
      end else if (token_taken_i) begin
        token_seen_q <= 1'b1;
      end
      trailer_push_q <= trailer_push;
      token_taken_q  <= token_taken_i && !take_desc_i;
      empty_take_q   <= take_desc_i && desc_empty_i;
    end
  end

  // The release pulse and its tag follow the close by exactly one clock.
  `OMR_ASSERT(a_release_after_close, release_valid_i == $past(trailer_push && has_tag_i), clk_i,
              rst_ni)
  `OMR_ASSERT(a_release_tag, !release_valid_i || release_tag_i == $past(tag_i), clk_i, rst_ni)

  // Each step takes the first clock with room.
  `OMR_ASSERT(a_header_first_clock, idle_i && desc_valid_i && push_ready_i |-> take_desc_i, clk_i,
              rst_ni)
  `OMR_ASSERT(a_header_written, take_desc_i |-> header_push, clk_i, rst_ni)
  `OMR_ASSERT(a_trailer_after_token, token_taken_q && push_ready_i |-> trailer_push, clk_i, rst_ni)
  `OMR_ASSERT(a_trailer_first_clock, trailer_state_i && push_ready_i |-> trailer_push, clk_i,
              rst_ni)
  `OMR_ASSERT(a_tagged_trailer_cause, trailer_push && has_tag_i |-> token_seen_q || push_timeout_i,
              clk_i, rst_ni)
  `OMR_ASSERT(a_no_header_at_close, trailer_push |-> !take_desc_i, clk_i, rst_ni)

  // COUNTS
  longint unsigned releases;
  longint unsigned headers_at_once;  // header in the clock after the close before
  longint unsigned trailers_after_token;
  longint unsigned empty_trailers_at_once;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      releases               <= 0;
      headers_at_once        <= 0;
      trailers_after_token   <= 0;
      empty_trailers_at_once <= 0;
    end else begin
      if (release_valid_i) releases <= releases + 1;
      if (take_desc_i && trailer_push_q) headers_at_once <= headers_at_once + 1;
      if (trailer_push && token_taken_q) trailers_after_token <= trailers_after_token + 1;
      if (trailer_push && empty_take_q) begin
        empty_trailers_at_once <= empty_trailers_at_once + 1;
      end
    end
  end

  `OMR_COVER(c_release, release_valid_i, clk_i, rst_ni)
  `OMR_COVER(c_header_at_once, take_desc_i && trailer_push_q, clk_i, rst_ni)
  `OMR_COVER(c_trailer_after_token, trailer_push && token_taken_q, clk_i, rst_ni)

  final begin
    $display("%m: %0d releases one clock after their close, %0d headers and %0d trailers in the first clock allowed, %0d empty events closed at once",
             releases, headers_at_once, trailers_after_token, empty_trailers_at_once);
  end

endmodule

bind omr_event_builder omr_builder_timing_check u_builder_timing_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .desc_valid_i   (desc_valid_i),
    .take_desc_i    (take_desc),
    .desc_empty_i   (desc_i.empty),
    .push_valid_i   (push_valid),
    .push_ready_i   (push_ready),
    .push_kind_i    (push_beat.kind),
    .push_timeout_i (push_beat.trailer.timeout),
    .idle_i         (control_q.state == S_IDLE),
    .trailer_state_i(control_q.state == S_TRAILER),
    .token_taken_i  (take_event_root && token),
    .has_tag_i      (control_q.has_tag),
    .tag_i          (control_q.tag),
    .release_valid_i(release_valid_o),
    .release_tag_i  (release_tag_o)
);
