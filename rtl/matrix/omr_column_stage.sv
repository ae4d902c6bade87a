// Column bus stage of one core: merges its own words into the traffic from above.
`include "omr_assert.svh"

module omr_column_stage
  import omr_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  hold_i,         // this core holds a token
    // words from the core above
    input  logic                  up_valid_i,
    input  col_word_t             up_word_i,
    output logic                  up_ready_o,
    // a token from above, offered to the core readout
    output logic                  token_valid_o,
    output logic      [TAG_W-1:0] token_tag_o,
    input  logic                  token_take_i,
    // words of this core
    input  logic                  own_valid_i,
    input  col_word_t             own_word_i,
    output logic                  own_ready_o,
    // towards the periphery
    output logic                  down_valid_o,
    output col_word_t             down_word_o,
    input  logic                  down_ready_i
);

  // INPUT SELECT
  // A token from above never enters the skid buffer. The readout takes it and
  // sends its own token after its records.
  logic      up_token;
  logic      skid_valid;
  logic      skid_ready;
  col_word_t skid_word;

  assign up_token = up_valid_i && up_word_i.token;
  assign token_valid_o = up_token;
  assign token_tag_o = up_word_i.tag;

  assign skid_valid = hold_i ? own_valid_i : (up_valid_i && !up_word_i.token);
  assign skid_word = hold_i ? own_word_i : up_word_i;
  assign own_ready_o = hold_i && skid_ready;
  assign up_ready_o = up_word_i.token ? token_take_i : (!hold_i && skid_ready);

  // SKID BUFFER
  omr_skid #(
      .T(col_word_t)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (skid_valid),
      .in_ready_o (skid_ready),
      .in_data_i  (skid_word),
      .out_valid_o(down_valid_o),
      .out_ready_i(down_ready_i),
      .out_data_o (down_word_o)
  );

  `OMR_ASSERT(a_own_needs_hold, !own_valid_i || hold_i, clk_i, rst_ni)
  `OMR_ASSERT(a_take_needs_token, !token_take_i || token_valid_o, clk_i, rst_ni)
  `OMR_ASSERT(a_up_stable, up_valid_i && !up_ready_o |=> up_valid_i && $stable(up_word_i), clk_i,
              rst_ni)
  `OMR_ASSERT_KNOWN(a_hold_known, hold_i, clk_i, rst_ni)

endmodule
