// Token holder of one core: reads its regions for the held tag in region order.
`include "omr_assert.svh"

module omr_core_readout
  import omr_pkg::*;
(
    input  logic                                                               clk_i,
    input  logic                                                               rst_ni,
    input  logic      [           ROW_W-1:0]                                   core_row_i,
    input  logic                                                               flush_i,
    input  logic                                                               strobe_i,
    input  logic                                                               trig_valid_i,
    input  logic      [           TAG_W-1:0]                                   trig_tag_i,
    // regions
    output logic      [           TAG_W-1:0]                                   read_tag_o,
    output logic                                                               read_active_o,
    input  logic      [REGIONS_PER_CORE-1:0]                                   tagged_i,
    input  logic      [REGIONS_PER_CORE-1:0]                                   readable_i,
    input  logic      [REGIONS_PER_CORE-1:0][PIXELS_PER_REGION-1:0]            hit_map_i,
    input  logic      [REGIONS_PER_CORE-1:0][PIXELS_PER_REGION-1:0][TOT_W-1:0] tot_i,
    output logic      [REGIONS_PER_CORE-1:0]                                   read_o,
    input  logic      [REGIONS_PER_CORE-1:0]                                   match_i,
    input  logic      [REGIONS_PER_CORE-1:0][            TAG_W-1:0]            match_tag_i,
    // column stage
    input  logic                                                               token_take_i,
    input  logic      [           TAG_W-1:0]                                   token_tag_i,
    output logic                                                               hold_o,
    output logic                                                               own_valid_o,
    output col_word_t                                                          own_word_o,
    input  logic                                                               own_ready_i,
    output logic                                                               seu_o
);

  localparam int unsigned WAIT_W = $clog2(STALE_WAIT + 1);

  // TOKEN STATE
  typedef struct packed {
    logic                        hold;
    logic [TAG_W-1:0]            tag;
    logic [REGIONS_PER_CORE-1:0] done;  // regions already read for this token
  } token_state_t;

  token_state_t state_q;
  token_state_t state_d;
  logic         state_seu;

  omr_tmr_reg #(
      .WIDTH($bits(token_state_t))
  ) u_state (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (state_d),
      .q_o        (state_q),
      .corrected_o(state_seu)
  );

  assign read_tag_o = state_q.tag;
  assign read_active_o = state_q.hold;
  assign hold_o = state_q.hold;

  // TARGET REGION
  // The done mask also covers a region whose tagged output lags its release.
  logic [REGIONS_PER_CORE-1:0] pending;
  logic [        REGION_W-1:0] target;
  logic                        any_pending;

  assign pending = tagged_i & ~state_q.done;
  assign any_pending = pending != '0;

  always_comb begin
    target = '0;
    for (int region = REGIONS_PER_CORE - 1; region >= 0; region--) begin
      if (pending[region]) begin
        target = REGION_W'(region);
      end
    end
  end

  // STALE WAIT
  logic [WAIT_W-1:0] wait_q;
  logic [WAIT_W-1:0] wait_d;
  logic              target_readable;
  logic              stale_due;

  assign target_readable = readable_i[target];
  assign stale_due = wait_q == WAIT_W'(STALE_WAIT);

  // OWN WORDS
  logic record_valid;
  logic token_out;
  logic emit_record;
  logic finish;

  assign record_valid = state_q.hold && any_pending && (target_readable || stale_due);
  assign token_out = state_q.hold && !any_pending;
  assign own_valid_o = record_valid || token_out;
  assign emit_record = record_valid && own_ready_i;
  assign finish = token_out && own_ready_i;

  always_comb begin
    own_word_o = '0;
    own_word_o.tag = state_q.tag;
    if (token_out) begin
      own_word_o.token = 1'b1;
    end else begin
      own_word_o.stale    = !target_readable;
      own_word_o.core_row = core_row_i;
      own_word_o.region   = target;
      own_word_o.hit_map  = hit_map_i[target];
      for (int pixel = 0; pixel < PIXELS_PER_REGION; pixel++) begin
        if (hit_map_i[target][pixel]) begin
          own_word_o.tot[pixel] = tot_i[target][pixel];
        end
      end
    end
  end

  // READ STROBE
  // The strobe leaves a flop to cut the path from the region's tag compare to
  // its entry state, so a region releases a read entry one clock after the
  // record. The held tag cannot change in that clock, so the region still
  // selects the same entry.
  logic [REGIONS_PER_CORE-1:0] read_d;
  logic                        read_seu;

  assign read_d = emit_record && !flush_i ? (REGIONS_PER_CORE'(1) << target) : '0;

  omr_tmr_reg #(
      .WIDTH(REGIONS_PER_CORE)
  ) u_read (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (read_d),
      .q_o        (read_o),
      .corrected_o(read_seu)
  );

  assign seu_o = state_seu || read_seu;

  // TOKEN HAND-OVER
  // The column stage takes a token only while none is held and its skid
  // buffer has room, so a token offered behind a held one is taken no earlier
  // than the clock after the held token leaves. A flush drops the token and
  // any read under way.
  always_comb begin
    state_d = state_q;
    if (flush_i) begin
      state_d = '0;
    end else if (token_take_i) begin
      state_d.hold = 1'b1;
      state_d.tag  = token_tag_i;
      state_d.done = '0;
    end else if (finish) begin
      state_d.hold = 1'b0;
    end else if (emit_record) begin
      state_d.done = state_q.done | read_d;
    end
  end

  always_comb begin
    wait_d = wait_q;
    if (!state_q.hold || emit_record || flush_i) begin
      wait_d = '0;
    end else if (any_pending && !target_readable && strobe_i && !stale_due) begin
      wait_d = wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      wait_q <= wait_d;
    end
  end

  // ASSERTIONS
  `OMR_ASSERT(a_read_one, $onehot0(read_o), clk_i, rst_ni)
  `OMR_ASSERT(a_read_after_record,
              read_o != '0 |-> $past(emit_record && !flush_i) &&
                  read_o == REGIONS_PER_CORE'(1) << $past(target), clk_i, rst_ni)
  `OMR_ASSERT(a_read_tagged, (read_o & ~tagged_i) == '0, clk_i, rst_ni)
  `OMR_ASSERT(a_wait_range, wait_q <= WAIT_W'(STALE_WAIT), clk_i, rst_ni)
  `OMR_ASSERT(a_own_stable_token,
              own_valid_o && own_word_o.token && !own_ready_i && !flush_i |=> own_valid_o, clk_i,
              rst_ni)
  `OMR_ASSERT(a_flush_drops_token, flush_i |=> !hold_o && !own_valid_o && wait_q == '0, clk_i,
              rst_ni)
  `OMR_ASSERT(a_take_free, !token_take_i || !state_q.hold, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_take_known, token_take_i, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Tags this core has passed and that were not broadcast again since. A match
  // on one of them means a region tagged an entry after its token went by.
  logic [MAX_TAGS-1:0] passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      if (trig_valid_i) begin
        passed_q[trig_tag_i] <= 1'b0;
      end
      if (finish) begin
        passed_q[state_q.tag] <= 1'b1;
      end
    end
  end

  for (genvar region = 0; region < REGIONS_PER_CORE; region++) begin : g_late_match
    `OMR_ASSERT(a_no_match_after_token, !(match_i[region] && passed_q[match_tag_i[region]]), clk_i,
                rst_ni)
  end
`endif

endmodule
