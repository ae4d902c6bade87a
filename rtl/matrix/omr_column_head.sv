// Column head: queues broadcast tags and injects their end tokens into core row 0.
`include "omr_assert.svh"

module omr_column_head
  import omr_pkg::*;
#(
    parameter int unsigned NUM_TAGS = 32
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  trig_valid_i,   // spine tap, registered here
    input  logic      [TAG_W-1:0] trig_tag_i,
    input  logic                  flush_i,        // spine tap, registered here
    output logic                  token_valid_o,
    output col_word_t             token_word_o,
    input  logic                  token_ready_i,
    output logic                  seu_o
);

  localparam int unsigned INDEX_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1;
  localparam int unsigned LINE = TOKEN_DELAY - 1;

  `OMR_ASSERT_INIT(a_num_tags, NUM_TAGS >= 2 && NUM_TAGS <= MAX_TAGS)
  `OMR_ASSERT_INIT(a_token_delay, TOKEN_DELAY >= 2)

  // RESET DISTRIBUTION STAGE
  logic rst_n;

  omr_reset_sync #(
      .STAGES(1)
  ) u_reset_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // BROADCAST REGISTER
  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
  } trigger_t;

  trigger_t             trigger_d;
  trigger_t             trigger_q;
  logic                 trig_valid_q;
  logic     [TAG_W-1:0] trig_tag_q;
  logic     [      3:0] corrected;

  omr_tmr_reg #(
      .WIDTH($bits(trigger_t))
  ) u_trigger (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .en_i       (1'b1),
      .d_i        (trigger_d),
      .q_o        (trigger_q),
      .corrected_o(corrected[0])
  );

  assign trigger_d    = '{valid: trig_valid_i, tag: trig_tag_i};
  assign trig_valid_q = trigger_q.valid;
  assign trig_tag_q   = trigger_q.tag;

  logic flush_q;

  omr_tmr_reg #(
      .WIDTH(1)
  ) u_flush (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .en_i       (1'b1),
      .d_i        (flush_i),
      .q_o        (flush_q),
      .corrected_o(corrected[3])
  );

  // QUEUE POINTERS
  // A tag is written at once and matures after TOKEN_DELAY clocks, when the
  // end of the delay line moves the mature pointer. Pointers and the delay
  // line are triplicated, because a lost pulse would hold every later token.
  typedef struct packed {
    logic               lap;
    logic [INDEX_W-1:0] index;
  } pointer_t;

  typedef struct packed {
    pointer_t        write;
    pointer_t        mature;
    pointer_t        read;
    logic [LINE-1:0] line;    // one bit per clock since the push
  } head_state_t;

  head_state_t state_q;
  head_state_t state_d;

  omr_tmr_reg #(
      .WIDTH($bits(head_state_t))
  ) u_state (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .en_i       (1'b1),
      .d_i        (state_d),
      .q_o        (state_q),
      .corrected_o(corrected[1])
  );

  function automatic pointer_t advance(pointer_t pointer);
    pointer_t next;
    next = pointer;
    if (pointer.index == INDEX_W'(NUM_TAGS - 1)) begin
      next.index = '0;
      next.lap   = !pointer.lap;
    end else begin
      next.index = pointer.index + 1'b1;
    end
    return next;
  endfunction

  logic push;
  logic pop;
  logic full;

  assign full = (state_q.write.index == state_q.read.index) &&
      (state_q.write.lap != state_q.read.lap);
  assign push = trig_valid_q;
  assign token_valid_o = state_q.read != state_q.mature;
  assign pop = token_valid_o && token_ready_i;

  always_comb begin
    state_d = state_q;
    state_d.line = {state_q.line[LINE-2:0], push};
    if (push) begin
      state_d.write = advance(state_q.write);
    end
    if (state_q.line[LINE-1]) begin
      state_d.mature = advance(state_q.mature);
    end
    if (pop) begin
      state_d.read = advance(state_q.read);
    end
    // A trigger that meets the flush goes with the queue, as in the regions.
    if (flush_q) begin
      state_d = '0;
    end
  end

  // TAG STORAGE
  // Each queued tag is triplicated and scrubbed every clock, so it is
  // corrected once however long it waits for its token slot.
  logic [NUM_TAGS-1:0][TAG_W-1:0] tag_q;
  logic [NUM_TAGS-1:0]            tag_corrected;

  for (genvar entry = 0; entry < NUM_TAGS; entry++) begin : g_tag
    omr_tmr_reg #(
        .WIDTH(TAG_W)
    ) u_tag (
        .clk_i      (clk_i),
        .rst_ni     (rst_n),
        .en_i       (push && (state_q.write.index == INDEX_W'(entry))),
        .d_i        (trig_tag_q),
        .q_o        (tag_q[entry]),
        .corrected_o(tag_corrected[entry])
    );
  end

  assign corrected[2] = |tag_corrected;
  assign seu_o = |corrected;

  always_comb begin
    token_word_o       = '0;
    token_word_o.token = 1'b1;
    token_word_o.tag   = tag_q[state_q.read.index];
  end

  // ASSERTIONS
  `OMR_ASSERT(a_no_overflow, !(push && full), clk_i, rst_n)
  `OMR_ASSERT(a_mature_behind_write, !state_q.line[LINE-1] || state_q.mature != state_q.write,
              clk_i, rst_n)
  `OMR_ASSERT(
      a_token_stable, token_valid_o && !token_ready_i && !flush_q |=> token_valid_o && $stable
                      (token_word_o), clk_i, rst_n)
  `OMR_ASSERT(a_flush_empties, flush_q |=> !token_valid_o && state_q == '0, clk_i, rst_n)
  `OMR_ASSERT_KNOWN(a_token_valid_known, token_valid_o, clk_i, rst_n)

endmodule
