// Proof harness of the column head: broadcast tags against the end tokens it injects.
`include "omr_assert.svh"

module omr_column_head_harness
  import omr_pkg::*;
#(
    parameter int unsigned NUM_TAGS = 4,
    parameter int unsigned INDEX_W  = 4,    // broadcast numbers, modulo
    parameter bit          FLUSH    = 1'b0  // flush_request_i empties the head
) (
    input logic               clk_i,
    input logic               flush_request_i,
    input logic               trig_request_i,
    input logic [  TAG_W-1:0] trig_tag_i,
    input logic               token_ready_i,
    input logic [INDEX_W-1:0] watch_index_i     // held in reset
);

  localparam int unsigned AGE_W = $clog2(TOKEN_DELAY + 2);
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // RESET
  logic started_q = 1'b0;
  logic rst_n;
  logic live_q;  // the head has left its own reset stage

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_n = started_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // LEGAL BROADCASTS
  // The tag pool keeps at most NUM_TAGS tags in flight, so the queue never
  // overflows.
  logic      [INDEX_W-1:0] sent_q;  // broadcasts, modulo
  logic      [INDEX_W-1:0] popped_q;  // tokens taken, modulo
  logic      [INDEX_W-1:0] pending;
  logic                    trig_valid;
  logic                    token_valid;
  col_word_t               token_word;
  logic                    pop;
  logic                    seu;

  assign pending = sent_q - popped_q;
  assign trig_valid = live_q && trig_request_i && 32'(pending) < NUM_TAGS;
  assign pop = token_valid && token_ready_i;

  // FLUSH
  // The head registers the flush like a trigger, so it acts in the clock
  // after flush (flush_q). Every broadcast sent up to then is dropped,
  // including one that arrived with the flush, and one in the clock of
  // flush_q is kept.
  logic flush;
  logic flush_q;
  logic after_flush_q;

  assign flush = FLUSH && live_q && flush_request_i;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      flush_q       <= 1'b0;
      after_flush_q <= 1'b0;
    end else begin
      flush_q       <= flush;
      after_flush_q <= flush_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      sent_q   <= '0;
      popped_q <= '0;
    end else begin
      if (trig_valid) sent_q <= sent_q + 1'b1;
      if (flush_q) popped_q <= sent_q;
      else if (pop) popped_q <= popped_q + 1'b1;
    end
  end

  // DESIGN UNDER PROOF
  omr_column_head #(
      .NUM_TAGS(NUM_TAGS)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .trig_valid_i (trig_valid),
      .trig_tag_i   (trig_tag_i),
      .flush_i      (flush),
      .token_valid_o(token_valid),
      .token_word_o (token_word),
      .token_ready_i(token_ready_i),
      .seu_o        (seu)
  );

  // WATCHED BROADCAST
  // One broadcast, chosen by its number while in reset, must come out as the
  // same-numbered token with its tag, no earlier than TOKEN_DELAY clocks after
  // it, and no later than one clock after that once every older token is gone.
  logic      [INDEX_W-1:0] watch_index_q;
  logic                    watched_q;
  logic      [  TAG_W-1:0] watched_tag_q;
  logic      [  AGE_W-1:0] age_q;
  logic                    watch_pop;
  logic                    watch_front;
  logic                    pop_ok;
  logic                    watch_ok;
  logic                    early_ok;
  logic                    progress_ok;
  logic                    word_ok;
  col_word_t               bare_token;  // the offered word with every field but tag zero

  always_comb begin
    bare_token       = '0;
    bare_token.token = 1'b1;
    bare_token.tag   = token_word.tag;
  end

  assign watch_pop = pop && popped_q == watch_index_q;
  assign watch_front = watched_q && popped_q == watch_index_q;
  assign pop_ok = !pop || pending != '0;
  assign watch_ok = !watch_pop || (watched_q && token_word.tag == watched_tag_q);
  assign early_ok = !(watch_front && token_valid) || 32'(age_q) >= TOKEN_DELAY;
  assign progress_ok = !watch_front || 32'(age_q) <= TOKEN_DELAY || token_valid;
  assign word_ok = !token_valid || token_word == bare_token;

  always_ff @(posedge clk_i) begin
    if (!rst_n) watch_index_q <= watch_index_i;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      watched_q <= 1'b0;
      age_q     <= '0;
    end else begin
      if (trig_valid && sent_q == watch_index_q) begin
        watched_q     <= 1'b1;
        watched_tag_q <= trig_tag_i;
        age_q         <= AGE_W'(1);
      end else begin
        if (watch_pop || flush_q) watched_q <= 1'b0;
        if (age_q != AGE_MAX) age_q <= age_q + 1'b1;
      end
    end
  end

  // OUTPUT HANDSHAKE
  logic      waiting_q;
  col_word_t waiting_word_q;
  logic      stable_ok;

  assign stable_ok = !waiting_q || (token_valid && token_word == waiting_word_q);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) waiting_q <= 1'b0;
    else waiting_q <= token_valid && !token_ready_i && !flush_q;
  end

  always_ff @(posedge clk_i) waiting_word_q <= token_word;

  // QUEUE INVARIANT
  // Induction needs the queue described against the broadcasts. Pointers are
  // counted as places modulo twice NUM_TAGS. Entries between read and mature
  // are due, the younger ones each have a bit in the delay line, and the
  // watched broadcast sits where its number and age put it.
  localparam int unsigned LINE = TOKEN_DELAY - 1;
  localparam int unsigned SPAN = 2 * NUM_TAGS;
  localparam int unsigned SLOT_W = $clog2(NUM_TAGS);

  logic              flush_ok;
  logic              write_lap;
  logic [SLOT_W-1:0] write_index;
  logic              mature_lap;
  logic [SLOT_W-1:0] mature_index;
  logic              read_lap;
  logic [SLOT_W-1:0] read_index;
  logic [  LINE-1:0] line;
  logic              queue_ok;

  assign write_lap    = u_dut.state_q.write.lap;
  assign write_index  = u_dut.state_q.write.index;
  assign mature_lap   = u_dut.state_q.mature.lap;
  assign mature_index = u_dut.state_q.mature.index;
  assign read_lap     = u_dut.state_q.read.lap;
  assign read_index   = u_dut.state_q.read.index;
  assign line         = u_dut.state_q.line;

  always_comb begin
    int unsigned write_place;
    int unsigned mature_place;
    int unsigned read_place;
    int unsigned queued;  // pushed, not taken
    int unsigned due;  // matured, not taken
    int unsigned young;  // ones in the delay line
    int unsigned ahead;  // broadcasts before the watched one, not taken
    int unsigned older;  // young entries pushed before the watched one

    write_place  = 32'(write_lap) * NUM_TAGS + 32'(write_index);
    mature_place = 32'(mature_lap) * NUM_TAGS + 32'(mature_index);
    read_place   = 32'(read_lap) * NUM_TAGS + 32'(read_index);
    queued       = (write_place + SPAN - read_place) % SPAN;
    due          = (mature_place + SPAN - read_place) % SPAN;
    young        = 0;
    for (int bit_index = 0; bit_index < LINE; bit_index++) begin
      young += 32'(line[bit_index]);
    end
    ahead = 32'(INDEX_W'(watch_index_q - popped_q));
    older = 0;
    for (int bit_index = 0; bit_index < LINE; bit_index++) begin
      if (32'(age_q) >= 2 && bit_index > 32'(age_q) - 2) older += 32'(line[bit_index]);
    end

    queue_ok = u_dut.flush_q == flush_q && 32'(write_index) < NUM_TAGS && 32'(mature_index) < NUM_TAGS
        && 32'(read_index) < NUM_TAGS && 32'(pending) <= NUM_TAGS
        && queued == 32'(pending) - 32'(u_dut.trig_valid_q)
        && young == (write_place + SPAN - mature_place) % SPAN && due + young == queued
        && u_dut.rst_n == live_q && (live_q || !u_dut.trig_valid_q)
        && watched_q == (ahead < 32'(pending));
    if (watched_q && ahead == queued) begin
      queue_ok = queue_ok && u_dut.trig_valid_q && u_dut.trig_tag_q == watched_tag_q
          && age_q == AGE_W'(1);
    end else if (watched_q) begin
      queue_ok = queue_ok && u_dut.tag_q[(32'(read_index)+ahead)%NUM_TAGS] == watched_tag_q;
      if (ahead < due) begin
        queue_ok = queue_ok && 32'(age_q) >= LINE + 2;
      end else begin
        queue_ok = queue_ok && 32'(age_q) >= 2 && 32'(age_q) <= LINE + 1
            && line[32'(age_q)-2] && older == ahead - due;
      end
    end
  end

  // Nothing queued before a flush is offered after it.
  assign flush_ok = !after_flush_q || !token_valid;

  // PROPERTIES
`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_n) begin
      assert (pop_ok);
      assert (watch_ok);
      assert (early_ok);
      assert (progress_ok);
      assert (word_ok);
      assert (stable_ok);
      assert (!seu);
      assert (queue_ok);
      assert (flush_ok);
    end
  end
`else
  `OMR_ASSERT(a_no_extra_token, token_valid && token_ready_i |-> sent_q != popped_q, clk_i, rst_n)
  `OMR_ASSERT(a_watch_order, watch_pop |-> watched_q && token_word.tag == watched_tag_q, clk_i,
              rst_n)
  `OMR_ASSERT(a_not_early, watch_front && token_valid |-> 32'(age_q) >= TOKEN_DELAY, clk_i, rst_n)
  `OMR_ASSERT(a_progress, watch_front && 32'(age_q) > TOKEN_DELAY |-> token_valid, clk_i, rst_n)
  `OMR_ASSERT(a_token_word, token_valid |-> token_word == bare_token, clk_i, rst_n)
  `OMR_ASSERT(a_token_stable, token_valid && !token_ready_i && !flush_q |=> token_valid && $stable
                              (token_word), clk_i, rst_n)
  `OMR_ASSERT(a_no_upset, !seu, clk_i, rst_n)
  `OMR_ASSERT(a_queue, queue_ok, clk_i, rst_n)
  `OMR_ASSERT(a_flush, flush_ok, clk_i, rst_n)
`endif

endmodule
