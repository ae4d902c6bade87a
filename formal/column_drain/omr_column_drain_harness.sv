// Proof harness of the column drain: chained column stages with modelled token holders.
`include "omr_assert.svh"

module omr_column_drain_harness
  import omr_pkg::*;
#(
    parameter int unsigned STAGES = 2,
    parameter int unsigned MAX_RECORDS = 3,  // records of one core per token
    parameter int unsigned INDEX_W = 4,  // record numbers per core, modulo
    parameter bit FAIR = 1'b0,  // no back-pressure and no idle token holder
    parameter int unsigned BOUND = 32,  // clocks a record may take, with FAIR set
    parameter int unsigned TAKE_BOUND = 32,  // clocks an offered token may wait, with FAIR set
    parameter bit FLUSH = 1'b0  // flush_i empties the column
) (
    input logic                        clk_i,
    input logic                        flush_i,
    input logic                        head_offer_i,
    input logic [          STAGES-1:0] emit_i,         // a holder offers its next word
    input logic [          STAGES-1:0] finish_i,       // that word is its token
    input logic                        down_ready_i,
    input logic [$clog2(STAGES+1)-1:0] watch_stage_i,  // held in reset
    input logic [         INDEX_W-1:0] watch_index_i   // held in reset
);

  localparam int unsigned STAGE_W = $clog2(STAGES + 1);
  localparam int unsigned RECORD_W = $clog2(MAX_RECORDS + 1);
  localparam int unsigned WAIT_W = $clog2(BOUND + 1);
  localparam int unsigned TAKE_W = $clog2(TAKE_BOUND + 2);

  // RESET
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_n = started_q;

  // WORDS
  // A record carries its core, its place in the token and its number among
  // the records of its core, so a lost, repeated or swapped record shows.
  function automatic col_word_t record_word(int unsigned stage, logic [TAG_W-1:0] tag,
                                            logic [RECORD_W-1:0] place, logic [INDEX_W-1:0] index);
    col_word_t word;
    word          = '0;
    word.tag      = tag;
    word.core_row = ROW_W'(stage);
    word.region   = REGION_W'(place);
    word.hit_map  = ~PIXELS_PER_REGION'(place);
    word.tot      = (PIXELS_PER_REGION * TOT_W)'(index);
    return word;
  endfunction

  function automatic col_word_t token_word(logic [TAG_W-1:0] tag);
    col_word_t word;
    word       = '0;
    word.token = 1'b1;
    word.tag   = tag;
    return word;
  endfunction

  // FLUSH
  // Every stage and every modelled holder and head act on the same clock, as
  // in a column. Whatever is in flight then is gone.
  logic flush;
  logic flush_q;

  assign flush = FLUSH && flush_i;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) flush_q <= 1'b0;
    else flush_q <= flush;
  end

  // BUS
  logic      [ STAGES:0] bus_valid;  // index s enters stage s
  col_word_t [ STAGES:0] bus_word;
  logic      [ STAGES:0] bus_ready;

  // COLUMN HEAD MODEL
  logic                  head_hold_q;
  logic      [TAG_W-1:0] head_tag_q;

  assign bus_valid[0] = head_hold_q || head_offer_i;
  assign bus_word[0]  = token_word(head_tag_q);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      head_hold_q <= 1'b0;
      head_tag_q  <= '0;
    end else begin
      head_hold_q <= bus_valid[0] && !bus_ready[0] && !flush;
      if (bus_valid[0] && bus_ready[0]) head_tag_q <= head_tag_q + 1'b1;
    end
  end

  // STAGES AND TOKEN HOLDERS
  // A holder cannot refuse a token. The stage takes it whenever it is ready,
  // and the holder then sends at most MAX_RECORDS records and its token on
  // clocks of its own choosing. It keeps an offered word until it moves.
  logic      [STAGES-1:0]               hold_q;
  logic      [STAGES-1:0][   TAG_W-1:0] tag_q;
  logic      [STAGES-1:0][RECORD_W-1:0] place_q;
  logic      [STAGES-1:0][ INDEX_W-1:0] sent_q;  // records sent, modulo
  logic      [STAGES-1:0]               offer_q;
  logic      [STAGES-1:0]               offer_token_q;
  logic      [STAGES-1:0]               own_valid;
  logic      [STAGES-1:0]               own_token;
  col_word_t [STAGES-1:0]               own_word;
  logic      [STAGES-1:0]               own_ready;
  logic      [STAGES-1:0][   TAG_W-1:0] token_tag;
  logic      [STAGES-1:0]               token_take;
  logic      [STAGES-1:0]               finish;
  logic      [STAGES-1:0]               record_sent;
  logic      [STAGES-1:0]               stage_seu;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    assign own_valid[stage] = hold_q[stage] && (offer_q[stage] || FAIR || emit_i[stage]);
    assign own_token[stage] = offer_q[stage] ? offer_token_q[stage]
        : (finish_i[stage] || place_q[stage] == RECORD_W'(MAX_RECORDS));
    always_comb begin
      if (own_token[stage]) own_word[stage] = token_word(tag_q[stage]);
      else own_word[stage] = record_word(stage, tag_q[stage], place_q[stage], sent_q[stage]);
    end

    assign finish[stage] = own_valid[stage] && own_token[stage] && own_ready[stage];
    assign record_sent[stage] = own_valid[stage] && !own_token[stage] && own_ready[stage];

    omr_column_stage u_stage (
        .clk_i        (clk_i),
        .rst_ni       (rst_n),
        .flush_i      (flush),
        .hold_i       (hold_q[stage]),
        .up_valid_i   (bus_valid[stage]),
        .up_word_i    (bus_word[stage]),
        .up_ready_o   (bus_ready[stage]),
        .token_take_o (token_take[stage]),
        .token_tag_o  (token_tag[stage]),
        .own_valid_i  (own_valid[stage]),
        .own_word_i   (own_word[stage]),
        .own_ready_o  (own_ready[stage]),
        .down_valid_o (bus_valid[stage+1]),
        .down_word_o  (bus_word[stage+1]),
        .down_ready_i (bus_ready[stage+1]),
        .seu_o        (stage_seu[stage])
    );

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        hold_q[stage]        <= 1'b0;
        tag_q[stage]         <= '0;
        place_q[stage]       <= '0;
        sent_q[stage]        <= '0;
        offer_q[stage]       <= 1'b0;
        offer_token_q[stage] <= 1'b0;
      end else begin
        offer_q[stage]       <= own_valid[stage] && !own_ready[stage];
        offer_token_q[stage] <= own_token[stage];
        if (record_sent[stage]) sent_q[stage] <= sent_q[stage] + 1'b1;
        if (token_take[stage]) begin
          hold_q[stage]  <= 1'b1;
          tag_q[stage]   <= token_tag[stage];
          place_q[stage] <= '0;
        end else if (finish[stage]) begin
          hold_q[stage] <= 1'b0;
        end else if (record_sent[stage]) begin
          place_q[stage] <= place_q[stage] + 1'b1;
        end
        if (flush) begin
          hold_q[stage]  <= 1'b0;
          place_q[stage] <= '0;
          offer_q[stage] <= 1'b0;
        end
      end
    end
  end

  assign bus_ready[STAGES] = FAIR || down_ready_i;

  // TOKEN ORDER
  // Every bus carries the tags in head order, each once. A record at the
  // periphery end belongs to the next token there and comes from a core no
  // higher than the record before it.
  logic                               out_valid;
  logic                               out_ready;
  logic                               out_fire;
  col_word_t                          out_word;
  logic      [   STAGES:1][TAG_W-1:0] expect_q;
  logic      [STAGE_W-1:0]            floor_q;
  logic                               token_order_ok;
  logic                               out_token_ok;
  logic                               out_record_ok;
  logic                               group_ok;

  assign out_valid = bus_valid[STAGES];
  assign out_ready = bus_ready[STAGES];
  assign out_fire  = out_valid && out_ready;
  assign out_word  = bus_word[STAGES];

  always_comb begin
    token_order_ok = 1'b1;
    for (int stage = 1; stage < STAGES; stage++) begin
      if (token_take[stage] && token_tag[stage] != expect_q[stage]) token_order_ok = 1'b0;
    end
  end

  assign out_token_ok = out_word == token_word(expect_q[STAGES]);
  assign out_record_ok = out_word.tag == expect_q[STAGES] && 32'(out_word.core_row) < STAGES
      && STAGE_W'(out_word.core_row) >= floor_q;
  assign group_ok = !out_fire || (out_word.token ? out_token_ok : out_record_ok);

  // After a flush every bus expects the next tag the head gives out.
  logic [TAG_W-1:0] head_tag_next;

  assign head_tag_next = head_tag_q + TAG_W'(bus_valid[0] && bus_ready[0]);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      expect_q <= '0;
      floor_q  <= '0;
    end else if (flush) begin
      expect_q <= {STAGES{head_tag_next}};
      floor_q  <= '0;
    end else begin
      for (int stage = 1; stage < STAGES; stage++) begin
        if (token_take[stage]) expect_q[stage] <= expect_q[stage] + 1'b1;
      end
      if (out_fire && out_word.token) begin
        expect_q[STAGES] <= expect_q[STAGES] + 1'b1;
        floor_q          <= '0;
      end else if (out_fire) begin
        floor_q <= STAGE_W'(out_word.core_row);
      end
    end
  end

  // WATCHED RECORD
  // One record, chosen by its core and number while in reset, is followed to
  // the periphery end. It must leave as the same-numbered record of its core,
  // unchanged, before the token of its tag.
  logic      [STAGE_W-1:0] watch_stage_q;
  logic      [INDEX_W-1:0] watch_index_q;
  logic                    watched_q;  // sent and not yet out
  col_word_t               watched_word_q;
  logic      [INDEX_W-1:0] left_q;  // records of the watched core that came out, modulo
  logic      [ WAIT_W-1:0] wait_q;
  logic                    watch_enter;
  logic                    watch_leave;
  logic                    watch_ok;
  logic                    watch_lost_ok;
  logic                    progress_ok;

  always_comb begin
    watch_enter = 1'b0;
    for (int stage = 0; stage < STAGES; stage++) begin
      if (STAGE_W'(stage) == watch_stage_q && record_sent[stage]
          && sent_q[stage] == watch_index_q) begin
        watch_enter = 1'b1;
      end
    end
  end

  assign watch_leave = out_fire && !out_word.token
      && STAGE_W'(out_word.core_row) == watch_stage_q && left_q == watch_index_q;
  assign watch_ok = !watch_leave || (watched_q && out_word == watched_word_q);
  assign watch_lost_ok = !(out_fire && out_word.token && watched_q
                           && out_word.tag == watched_word_q.tag);
  assign progress_ok = !FAIR || wait_q < WAIT_W'(BOUND);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      watch_stage_q <= watch_stage_i;
      watch_index_q <= watch_index_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      watched_q <= 1'b0;
      left_q    <= '0;
      wait_q    <= '0;
    end else begin
      if (watch_enter) begin
        watched_q      <= 1'b1;
        watched_word_q <= own_word[watch_stage_q];
      end else if (watch_leave) begin
        watched_q <= 1'b0;
      end
      if (out_fire && !out_word.token && STAGE_W'(out_word.core_row) == watch_stage_q) begin
        left_q <= left_q + 1'b1;
      end
      if (!watched_q || watch_leave) wait_q <= '0;
      else if (wait_q != '1) wait_q <= wait_q + 1'b1;
      // A record of the watched core in flight is lost, so its count restarts
      // at the records it has sent.
      if (flush) begin
        watched_q <= 1'b0;
        wait_q    <= '0;
        left_q    <= sent_q[watch_stage_q] + INDEX_W'(record_sent[watch_stage_q]);
      end
    end
  end

  // TOKEN WAIT
  // Clocks in which a stage is offered a token and does not take it. The
  // offered token stays on the bus until taken, so the count is the wait of
  // one token.
  logic [STAGES-1:0]             token_offer;
  logic [STAGES-1:0][TAKE_W-1:0] take_wait_q;
  logic                          take_wait_ok;

  always_comb begin
    take_wait_ok = 1'b1;
    for (int stage = 0; stage < STAGES; stage++) begin
      token_offer[stage] = bus_valid[stage] && bus_word[stage].token;
      if (FAIR && 32'(take_wait_q[stage]) > TAKE_BOUND) take_wait_ok = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      take_wait_q <= '0;
    end else begin
      for (int stage = 0; stage < STAGES; stage++) begin
        if (flush || !token_offer[stage] || token_take[stage]) take_wait_q[stage] <= '0;
        else if (take_wait_q[stage] != '1) take_wait_q[stage] <= take_wait_q[stage] + 1'b1;
      end
    end
  end

  // OUTPUT HANDSHAKE
  logic      out_waiting_q;
  col_word_t out_waiting_word_q;
  logic      stable_ok;

  assign stable_ok = !out_waiting_q || (out_valid && out_word == out_waiting_word_q);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      out_waiting_q <= 1'b0;
    end else begin
      out_waiting_q <= out_valid && !out_ready && !flush;
    end
  end

  always_ff @(posedge clk_i) out_waiting_word_q <= out_word;

  // PIPELINE INVARIANT
  // Induction needs the whole drain described. Walked from the periphery end
  // upwards, the skid entries and token holders form one sequence: tokens and
  // holding holders in tag order, each record between the tokens of its tag
  // and sorted by core, and the records of the watched core numbered from
  // left_q up to sent_q. The skid buffers are looked into for this.
  logic      [STAGES-1:0][1:0] slot_valid;
  col_word_t [STAGES-1:0][1:0] slot_word;
  logic                        flow_ok;
  logic                        flush_ok;
  logic                        upset_ok;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_peek
    // The token flag and tag of an entry are the voted guard, not the payload copy.
    assign slot_valid[stage][0] = g_stage[stage].u_stage.u_skid.valid_q.main;
    assign slot_valid[stage][1] = g_stage[stage].u_stage.u_skid.valid_q.skid;

    always_comb begin
      slot_word[stage][0] = g_stage[stage].u_stage.u_skid.main_data_q;
      slot_word[stage][1] = g_stage[stage].u_stage.u_skid.skid_data_q;
      {slot_word[stage][0].token, slot_word[stage][0].tag} =
          g_stage[stage].u_stage.u_skid.main_guard_q;
      {slot_word[stage][1].token, slot_word[stage][1].tag} =
          g_stage[stage].u_stage.u_skid.skid_guard_q;
    end
  end

  // READY AND TAKE
  // The ready shown upstream is taken from the holder flop and the skid valid
  // bit alone, so it cannot follow the incoming valid or word.
  logic [STAGES-1:0] ready_expect;
  logic              ready_ok;
  logic              take_ok;

  always_comb begin
    ready_ok = 1'b1;
    take_ok  = 1'b1;
    for (int stage = 0; stage < STAGES; stage++) begin
      ready_expect[stage] = !hold_q[stage] && !slot_valid[stage][1];
      ready_ok = ready_ok && bus_ready[stage] == ready_expect[stage];
      take_ok = take_ok && token_take[stage] == (token_offer[stage] && ready_expect[stage]);
    end
  end

  always_comb begin
    logic      [  TAG_W-1:0] tag;
    logic      [STAGE_W-1:0] floor;
    logic      [INDEX_W-1:0] index;
    logic                    found;
    col_word_t               word;

    flow_ok = 32'(floor_q) < STAGES;
    tag     = expect_q[STAGES];
    floor   = floor_q;
    index   = left_q;
    found   = 1'b0;
    for (int stage = STAGES - 1; stage >= 0; stage--) begin
      flow_ok = flow_ok && (slot_valid[stage][0] || !slot_valid[stage][1]);
      for (int slot = 0; slot < 2; slot++) begin
        word = slot_word[stage][slot];
        if (slot_valid[stage][slot] && word.token) begin
          flow_ok = flow_ok && word == token_word(tag);
          tag     = tag + 1'b1;
          floor   = '0;
        end else if (slot_valid[stage][slot]) begin
          flow_ok = flow_ok && word.tag == tag && 32'(word.core_row) <= stage
              && STAGE_W'(word.core_row) >= floor;
          floor = STAGE_W'(word.core_row);
          if (STAGE_W'(word.core_row) == watch_stage_q) begin
            flow_ok = flow_ok && INDEX_W'(word.tot) == index;
            if (index == watch_index_q) begin
              found   = 1'b1;
              flow_ok = flow_ok && word == watched_word_q;
            end
            index = index + 1'b1;
          end
        end
      end
      if (hold_q[stage]) begin
        flow_ok = flow_ok && tag_q[stage] == tag && 32'(floor) <= stage;
        tag     = tag + 1'b1;
        floor   = '0;
      end else begin
        flow_ok = flow_ok && (32'(floor) < stage || floor == '0);
      end
      flow_ok = flow_ok && (hold_q[stage] || !offer_q[stage]);
      flow_ok = flow_ok && (32'(place_q[stage]) < MAX_RECORDS
          || (32'(place_q[stage]) == MAX_RECORDS && (!offer_q[stage] || offer_token_q[stage])));
      if (stage > 0) flow_ok = flow_ok && expect_q[stage] == tag;
      if (STAGE_W'(stage) == watch_stage_q) flow_ok = flow_ok && sent_q[stage] == index;
    end
    flow_ok = flow_ok && head_tag_q == tag && watched_q == found;

    // Without back-pressure the last stage gives its main entry on every
    // clock, so its skid entry stays empty.
    if (FAIR) flow_ok = flow_ok && !slot_valid[STAGES-1][1];
  end

  // Nothing survives a flush, and clearing all copies is no correction.
  assign flush_ok = !flush_q || (slot_valid == '0 && !head_hold_q && hold_q == '0);
  assign upset_ok = stage_seu == '0;

  // PROPERTIES
`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_n) begin
      assert (token_order_ok);
      assert (group_ok);
      assert (watch_ok);
      assert (watch_lost_ok);
      assert (progress_ok);
      assert (take_wait_ok);
      assert (ready_ok);
      assert (take_ok);
      assert (stable_ok);
      assert (flow_ok);
      assert (flush_ok);
      assert (upset_ok);
    end
  end

  // The worst cases of both bounds are reached.
  if (FAIR) begin : g_worst_cover
    always @(posedge clk_i) begin
      if (rst_n) begin
        c_take_worst : cover (token_take[0] && 32'(take_wait_q[0]) == TAKE_BOUND);
        c_record_worst : cover (watch_leave && 32'(wait_q) == BOUND - 1);
      end
    end
  end
`else
  for (genvar stage = 1; stage < STAGES; stage++) begin : g_token_order
    `OMR_ASSERT(a_token_order, token_take[stage] |-> token_tag[stage] == expect_q[stage], clk_i,
                rst_n)
  end
  `OMR_ASSERT(a_out_token, out_fire && out_word.token |-> out_token_ok, clk_i, rst_n)
  `OMR_ASSERT(a_out_group, out_fire && !out_word.token |-> out_record_ok, clk_i, rst_n)
  `OMR_ASSERT(a_watch_order, watch_leave |-> watched_q && out_word == watched_word_q, clk_i, rst_n)
  `OMR_ASSERT(a_watch_lost,
              out_fire && out_word.token && watched_q |-> out_word.tag != watched_word_q.tag,
              clk_i, rst_n)
  if (FAIR) begin : g_progress
    `OMR_ASSERT(a_progress, watched_q |-> wait_q < WAIT_W'(BOUND), clk_i, rst_n)
    for (genvar stage = 0; stage < STAGES; stage++) begin : g_take_wait
      `OMR_ASSERT(a_take_wait, 32'(take_wait_q[stage]) <= TAKE_BOUND, clk_i, rst_n)
    end
  end
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_ready
    `OMR_ASSERT(a_up_ready, bus_ready[stage] == ready_expect[stage], clk_i, rst_n)
    `OMR_ASSERT(a_token_take, token_take[stage] == (token_offer[stage] && ready_expect[stage]),
                clk_i, rst_n)
  end
  `OMR_ASSERT(a_flow, flow_ok, clk_i, rst_n)
  `OMR_ASSERT(a_flush, flush_ok, clk_i, rst_n)
  `OMR_ASSERT(a_no_upset, upset_ok, clk_i, rst_n)
  `OMR_ASSERT(a_out_stable, out_valid && !out_ready && !flush |=> out_valid && $stable(out_word),
              clk_i, rst_n)
`endif

endmodule
