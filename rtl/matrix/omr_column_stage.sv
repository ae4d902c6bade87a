// Column bus stage of one core: merges its own words into the traffic from above.
`include "omr_assert.svh"

module omr_column_stage
  import omr_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,        // watchdog recovery, empties both entries
    input  logic                  hold_i,         // this core holds a token
    // words from the core above
    input  logic                  up_valid_i,
    input  col_word_t             up_word_i,
    output logic                  up_ready_o,
    // a token from above, taken by the core readout
    output logic                  token_take_o,
    output logic      [TAG_W-1:0] token_tag_o,
    // words of this core
    input  logic                  own_valid_i,
    input  col_word_t             own_word_i,
    output logic                  own_ready_o,
    // towards the periphery
    output logic                  down_valid_o,
    output col_word_t             down_word_o,
    input  logic                  down_ready_i,
    output logic                  seu_o           // a token flag, tag or valid copy corrected
);

  // INPUT SELECT
  // A token from above never enters the skid buffer, the readout takes it and
  // sends its own token after its records. The ready comes from the hold and
  // skid flops alone, for records and tokens alike, so no path enters the core
  // at up_valid_i or up_word_i and leaves it at up_ready_o.
  logic      skid_valid;
  logic      skid_ready;
  col_word_t skid_word;

  assign up_ready_o = !hold_i && skid_ready;
  assign token_take_o = up_valid_i && up_word_i.token && up_ready_o;
  assign token_tag_o = up_word_i.tag;

  assign skid_valid = hold_i ? own_valid_i : (up_valid_i && !up_word_i.token);
  assign skid_word = hold_i ? own_word_i : up_word_i;
  assign own_ready_o = hold_i && skid_ready;

  // SKID BUFFER
  // The token flag and the tag decide where a word goes, so they sit in the
  // triplicated guard beside the valid bits. Hit data is not protected.
  typedef struct packed {
    logic             token;
    logic [TAG_W-1:0] tag;
  } guard_t;

  guard_t    skid_guard;
  guard_t    down_guard;
  col_word_t down_data;

  assign skid_guard = '{token: skid_word.token, tag: skid_word.tag};

  omr_tmr_skid #(
      .T      (col_word_t),
      .GUARD_W($bits(guard_t))
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (flush_i),
      .in_valid_i (skid_valid),
      .in_ready_o (skid_ready),
      .in_data_i  (skid_word),
      .in_guard_i (skid_guard),
      .out_valid_o(down_valid_o),
      .out_ready_i(down_ready_i),
      .out_data_o (down_data),
      .out_guard_o(down_guard),
      .corrected_o(seu_o)
  );

  always_comb begin
    down_word_o       = down_data;
    down_word_o.token = down_guard.token;
    down_word_o.tag   = down_guard.tag;
  end

  `OMR_ASSERT(a_own_needs_hold, !own_valid_i || hold_i, clk_i, rst_ni)
  `OMR_ASSERT(a_take_needs_free, !token_take_o || !hold_i, clk_i, rst_ni)
  `OMR_ASSERT(a_take_skid_room, !token_take_o || skid_ready, clk_i, rst_ni)
  `OMR_ASSERT(a_up_stable, up_valid_i && !up_ready_o && !flush_i |=> up_valid_i && $stable
                           (up_word_i), clk_i, rst_ni)
  `OMR_ASSERT(a_flush_empties, flush_i |=> !down_valid_o, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_hold_known, hold_i, clk_i, rst_ni)

endmodule
