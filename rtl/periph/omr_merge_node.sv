// Two-input merge node: left records, then right records, then one token per tag.
`include "omr_assert.svh"

module omr_merge_node
  import omr_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       flush_i,        // watchdog recovery, empties the node
    input  logic       left_valid_i,
    input  tree_beat_t left_i,
    output logic       left_ready_o,
    input  logic       right_valid_i,
    input  tree_beat_t right_i,
    output logic       right_ready_o,
    output logic       out_valid_o,
    output tree_beat_t out_o,
    input  logic       out_ready_i,
    output logic       seu_o           // a phase, valid, token or tag copy corrected
);

  // BEAT DECODE
  logic left_lone_token;
  logic left_token_second;
  logic right_token;

  assign left_lone_token = left_i.valid[0] && left_i.word[0].token;
  assign left_token_second = left_i.valid[1] && left_i.word[1].token;
  assign right_token = (right_i.valid[0] && right_i.word[0].token)
      || (right_i.valid[1] && right_i.word[1].token);

  // SELECTION
  logic       right_phase_q;  // left token of this tag already taken
  logic       right_phase_d;
  logic       push_valid;
  logic       push_ready;
  tree_beat_t push_beat;

  always_comb begin
    left_ready_o  = 1'b0;
    right_ready_o = 1'b0;
    push_valid    = 1'b0;
    push_beat     = left_i;
    right_phase_d = right_phase_q;

    if (!right_phase_q) begin
      if (left_valid_i && left_lone_token) begin
        // The left token is dropped without needing output space. The right
        // beat goes out in the same clock, so an empty tag costs one clock.
        left_ready_o  = 1'b1;
        right_phase_d = 1'b1;
        if (right_valid_i && push_ready) begin
          right_ready_o = 1'b1;
          push_valid    = 1'b1;
          push_beat     = right_i;
          right_phase_d = !right_token;
        end
      end else if (left_valid_i && push_ready) begin
        left_ready_o       = 1'b1;
        push_valid         = 1'b1;
        push_beat.valid[1] = left_i.valid[1] && !left_token_second;
        right_phase_d      = left_token_second;
      end
    end else if (right_valid_i && push_ready) begin
      right_ready_o = 1'b1;
      push_valid    = 1'b1;
      push_beat     = right_i;
      right_phase_d = !right_token;
    end
    if (flush_i) begin
      right_phase_d = 1'b0;
    end
  end

  // TRIPLICATED CONTROL
  // The phase, the beat valid bits, the token flags and the tags are
  // triplicated. No node compares the tags, but the builder ends an event on
  // a tag that differs, so an upset there would cost a recovery. The tags
  // are placed above the flags, so the flag bits keep their places.
  typedef struct packed {
    logic [1:0][TAG_W-1:0] tag;
    logic [1:0]            valid;
    logic [1:0]            token;
  } guard_t;

  guard_t           push_guard;
  guard_t           out_guard;
  tree_beat_t       out_data;
  logic       [1:0] corrected;

  omr_tmr_reg #(
      .WIDTH(1)
  ) u_phase (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (right_phase_d),
      .q_o        (right_phase_q),
      .corrected_o(corrected[0])
  );

  // OUTPUT REGISTER
  assign push_guard = '{
          tag: {push_beat.word[1].tag, push_beat.word[0].tag},
          valid: push_beat.valid,
          token: {push_beat.word[1].token, push_beat.word[0].token}
      };

  omr_tmr_skid #(
      .T      (tree_beat_t),
      .GUARD_W($bits(guard_t))
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush_i),
      .in_valid_i (push_valid),
      .in_ready_o (push_ready),
      .in_data_i  (push_beat),
      .in_guard_i (push_guard),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .out_guard_o(out_guard),
      .corrected_o(corrected[1])
  );

  always_comb begin
    out_o               = out_data;
    out_o.valid         = out_guard.valid;
    out_o.word[0].token = out_guard.token[0];
    out_o.word[1].token = out_guard.token[1];
    out_o.word[0].tag   = out_guard.tag[0];
    out_o.word[1].tag   = out_guard.tag[1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seu_o <= 1'b0;
    end else begin
      seu_o <= |corrected;
    end
  end

  // ASSERTIONS
  function automatic logic well_formed(tree_beat_t beat);
    return beat.valid[0] && !(beat.word[0].token && beat.valid[1]);
  endfunction

  logic left_waits;
  logic right_waits;

  assign left_waits  = left_valid_i && !left_ready_o;
  assign right_waits = right_valid_i && !right_ready_o;

  // The flush ends every transfer in progress, so the hold rules skip it.
  `OMR_ASSERT(a_left_held, left_waits && !flush_i |=> left_valid_i && $stable(left_i.valid), clk_i,
              rst_ni)
  `OMR_ASSERT(a_left_stable, left_waits && !flush_i |=> $stable(left_i.word[0]), clk_i, rst_ni)
  `OMR_ASSERT(a_right_held, right_waits && !flush_i |=> right_valid_i && $stable(right_i.valid),
              clk_i, rst_ni)
  `OMR_ASSERT(a_right_stable, right_waits && !flush_i |=> $stable(right_i.word[0]), clk_i, rst_ni)
  `OMR_ASSERT(a_left_shape, !left_valid_i || well_formed(left_i), clk_i, rst_ni)
  `OMR_ASSERT(a_right_shape, !right_valid_i || well_formed(right_i), clk_i, rst_ni)
  `OMR_ASSERT(a_push_shape, !push_valid || well_formed(push_beat), clk_i, rst_ni)
  `OMR_ASSERT(a_out_shape, !out_valid_o || well_formed(out_o), clk_i, rst_ni)
  `OMR_ASSERT(a_flush_empties, flush_i |=> !out_valid_o && !right_phase_q && push_ready, clk_i,
              rst_ni)
  `OMR_ASSERT_KNOWN(a_phase_known, right_phase_q, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_ready_known, out_ready_i, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_flush_known, flush_i, clk_i, rst_ni)
  `OMR_COVER(c_flush_full, flush_i && !push_ready, clk_i, rst_ni)
  `OMR_COVER(c_flush_right_phase, flush_i && right_phase_q, clk_i, rst_ni)

endmodule
