// End-of-column buffer that tags records with their column and feeds one merge-tree leaf.
`include "omr_assert.svh"

module omr_eoc_fifo
  import omr_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [COL_W-1:0] column_i,      // static
    input  logic             flush_i,       // watchdog recovery, empties the buffer
    input  logic             col_valid_i,
    input  col_word_t        col_word_i,
    output logic             col_ready_o,
    output logic             beat_valid_o,
    output tree_beat_t       beat_o,
    input  logic             beat_ready_i,
    output logic             seu_o          // a pointer, token flag or tag copy corrected
);

  localparam int unsigned DEPTH = EOC_FIFO_DEPTH;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);

  `OMR_ASSERT_INIT(a_depth_pow2, DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)

  // STORAGE AND POINTERS
  // Pointers, fill level and the token flag and tag of every word are
  // triplicated. The rest of a word is hit data and is not protected.
  typedef struct packed {
    logic              ready;      // room for a word, the registered col_ready_o
    logic [PTR_W-1:0]  write_ptr;
    logic [PTR_W-1:0]  read_ptr;
    logic [FILL_W-1:0] fill;
    logic              held;       // beat shown last clock and not taken
    logic              held_pair;
  } state_t;

  localparam state_t STATE_RESET = '{ready: 1'b1, default: '0};

  typedef struct packed {
    logic             token;
    logic [TAG_W-1:0] tag;
  } guard_t;

  col_word_t              mem_q           [DEPTH];
  guard_t    [ DEPTH-1:0] guard_q;
  logic      [ DEPTH-1:0] guard_corrected;
  state_t                 state_q;
  state_t                 state_d;
  logic                   state_corrected;
  logic      [ PTR_W-1:0] write_ptr_q;
  logic      [ PTR_W-1:0] read_ptr_q;
  logic      [FILL_W-1:0] fill_q;
  logic      [FILL_W-1:0] fill_d;
  logic                   held_q;
  logic                   held_pair_q;
  logic                   push;
  logic                   pop;
  logic                   pair;
  col_word_t              first_word;
  col_word_t              second_word;

  assign write_ptr_q = state_q.write_ptr;
  assign read_ptr_q  = state_q.read_ptr;
  assign fill_q      = state_q.fill;
  assign held_q      = state_q.held;
  assign held_pair_q = state_q.held_pair;

  // The ready leaves from the state register, because the matrix is laid
  // out apart and met only by budget. It is the fill compare of the next
  // state, so it equals the compare of the present one.
  assign col_ready_o = state_q.ready;
  assign push        = col_valid_i && col_ready_o;

  always_comb begin
    first_word        = mem_q[read_ptr_q];
    first_word.token  = guard_q[read_ptr_q].token;
    first_word.tag    = guard_q[read_ptr_q].tag;
    second_word       = mem_q[read_ptr_q+1'b1];
    second_word.token = guard_q[read_ptr_q+1'b1].token;
    second_word.tag   = guard_q[read_ptr_q+1'b1].tag;
  end

  // OUTPUT BEAT
  // A beat that waits keeps its size, even when a second word lands behind
  // a lone first word, because valid must hold its data until taken.
  assign pair = held_q ? held_pair_q : (fill_q >= FILL_W'(2)) && !first_word.token;
  assign beat_valid_o = (fill_q != '0);
  assign pop = beat_valid_o && beat_ready_i;

  function automatic tree_word_t to_tree(col_word_t word);
    tree_word_t tree;
    tree.token    = word.token;
    tree.stale    = word.stale;
    tree.tag      = word.tag;
    tree.column   = word.token ? '0 : column_i;
    tree.core_row = word.core_row;
    tree.region   = word.region;
    tree.hit_map  = word.hit_map;
    tree.tot      = word.tot;
    return tree;
  endfunction

  always_comb begin
    beat_o.valid   = {pair, beat_valid_o};
    beat_o.word[0] = to_tree(first_word);
    beat_o.word[1] = to_tree(second_word);
  end

  // FILL LEVEL
  // The matrix meets this unit only by budget, so col_valid_i reaches the
  // fill and ready flops as a select and never through the adder or the
  // compare. Both outcomes are formed from flops and beat_ready_i.
  logic [FILL_W-1:0] fill_popped;
  logic [FILL_W-1:0] fill_pushed;
  logic              ready_popped;
  logic              ready_pushed;

  assign fill_popped  = pop ? fill_q - (pair ? FILL_W'(2) : FILL_W'(1)) : fill_q;
  assign fill_pushed  = fill_popped + 1'b1;
  assign ready_popped = (fill_popped != FILL_W'(DEPTH));
  assign ready_pushed = (fill_pushed != FILL_W'(DEPTH));
  assign fill_d       = push ? fill_pushed : fill_popped;

  // A flush wins over a word moving on the same edge, on either side. The
  // matrix and the merge tree drop theirs on that edge too.
  always_comb begin
    state_d           = state_q;
    state_d.fill      = fill_d;
    state_d.ready     = push ? ready_pushed : ready_popped;
    state_d.held      = beat_valid_o && !beat_ready_i;
    state_d.held_pair = pair;
    if (push) begin
      state_d.write_ptr = write_ptr_q + 1'b1;
    end
    if (pop) begin
      state_d.read_ptr = read_ptr_q + (pair ? PTR_W'(2) : PTR_W'(1));
    end
    if (flush_i) begin
      state_d = STATE_RESET;
    end
  end

  omr_tmr_reg #(
      .WIDTH      ($bits(state_t)),
      .RESET_VALUE(STATE_RESET)
  ) u_state (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (state_d),
      .q_o        (state_q),
      .corrected_o(state_corrected)
  );

  guard_t in_guard;

  assign in_guard = '{token: col_word_i.token, tag: col_word_i.tag};

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_guard
    omr_tmr_reg #(
        .WIDTH($bits(guard_t))
    ) u_guard (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .en_i       (push && (write_ptr_q == PTR_W'(entry))),
        .d_i        (in_guard),
        .q_o        (guard_q[entry]),
        .corrected_o(guard_corrected[entry])
    );
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[write_ptr_q] <= col_word_i;
    end
  end

  // CORRECTIONS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seu_o <= 1'b0;
    end else begin
      seu_o <= state_corrected || (|guard_corrected);
    end
  end

  // ASSERTIONS
  logic col_waits;
  logic beat_waits;

  assign col_waits  = col_valid_i && !col_ready_o;
  assign beat_waits = beat_valid_o && !beat_ready_i;

  // The flush ends every transfer in progress, so the hold rules skip it.
  `OMR_ASSERT(a_fill_range, fill_q <= FILL_W'(DEPTH), clk_i, rst_ni)
  `OMR_ASSERT(a_ready_fill, col_ready_o == (fill_q != FILL_W'(DEPTH)), clk_i, rst_ni)
  `OMR_ASSERT(a_col_stable, col_waits && !flush_i |=> col_valid_i && $stable(col_word_i), clk_i,
              rst_ni)
  `OMR_ASSERT(a_beat_held, beat_waits && !flush_i |=> beat_valid_o && $stable(beat_o.valid), clk_i,
              rst_ni)
  `OMR_ASSERT(a_beat_first, beat_waits && !flush_i |=> $stable(beat_o.word[0]), clk_i, rst_ni)
  `OMR_ASSERT(a_beat_second, beat_waits && pair && !flush_i |=> $stable(beat_o.word[1]), clk_i,
              rst_ni)
  `OMR_ASSERT(a_flush_empties, flush_i |=> !beat_valid_o && col_ready_o, clk_i, rst_ni)
  `OMR_ASSERT(a_token_last, !(pair && first_word.token), clk_i, rst_ni)
  `OMR_ASSERT(a_pair_filled, !(beat_valid_o && pair) || fill_q >= FILL_W'(2), clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_col_valid_known, col_valid_i, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_beat_ready_known, beat_ready_i, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_flush_known, flush_i, clk_i, rst_ni)
  `OMR_COVER(c_flush_full, flush_i && !col_ready_o, clk_i, rst_ni)
  `OMR_COVER(c_flush_held, flush_i && held_q, clk_i, rst_ni)

endmodule
