// Formal harness: ordered leaf generators into a merge node or a small tree, and a root checker.
module omr_merge_harness
  import omr_pkg::*;
#(
    parameter int unsigned LEAVES   = 2,
    parameter int unsigned SEQ_W    = 3,    // counts the records of one leaf in one tag
    parameter int unsigned SLOT_W   = 2,    // tags a leaf may run ahead of the root, as an index
    parameter bit          KEY_ONLY = 1'b0  // compare token, tag, column and place only
) (
    input logic                   clk_i,
    input logic [LEAVES-1:0]      offer_i,      // a generator shows a new beat
    input logic [LEAVES-1:0][1:0] shape_i,
    input logic                   root_ready_i
);

  localparam int unsigned SLOTS = 1 << SLOT_W;
  localparam int unsigned COUNT_TAG_W = SLOT_W + 1;  // tags wrap here in the harness
  localparam int unsigned LEAF_W = (LEAVES > 1) ? $clog2(LEAVES) : 1;
  localparam logic [SEQ_W-1:0] SEQ_LAST = SEQ_W'((1 << SEQ_W) - 2);

  typedef enum logic [1:0] {
    SHAPE_ONE,        // record
    SHAPE_TWO,        // record, record
    SHAPE_ONE_TOKEN,  // record, token
    SHAPE_TOKEN       // token
  } shape_e;

  // RESET
  // The initial value is the reset of the proof, so it stays despite the lint rule.
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic rst_n;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_n = started_q;

  // RECORD CONTENTS
  // Every field of a record follows from its leaf, tag and place in the tag,
  // so the checker can tell a lost, repeated, moved or mixed-up word.
  function automatic tree_word_t record_word(logic [COL_W-1:0] leaf, logic [TAG_W-1:0] tag,
                                             logic [SEQ_W-1:0] seq);
    tree_word_t word;
    word          = '0;
    word.tag      = tag;
    word.column   = leaf;
    word.core_row = ROW_W'(seq);
    word.region   = REGION_W'(seq) ^ leaf[REGION_W-1:0];
    word.hit_map  = ~4'(seq);
    word.stale    = seq[0];
    word.tot      = {tag[3:0], 4'(seq), leaf[3:0], 4'hA};
    return word;
  endfunction

  // The nodes never look inside a record, so the tree tasks compare only the
  // bits that tell records apart and leave the rest out of the proof.
  function automatic logic same_word(tree_word_t a, tree_word_t b);
    if (KEY_ONLY) begin
      return a.token == b.token && a.tag[COUNT_TAG_W-1:0] == b.tag[COUNT_TAG_W-1:0]
          && a.column[LEAF_W-1:0] == b.column[LEAF_W-1:0]
          && a.core_row[SEQ_W-1:0] == b.core_row[SEQ_W-1:0];
    end
    return a == b;
  endfunction

  function automatic tree_word_t token_word(logic [TAG_W-1:0] tag);
    tree_word_t word;
    word       = '0;
    word.token = 1'b1;
    word.tag   = tag;
    return word;
  endfunction

  // GENERATORS
  logic       [LEAVES-1:0]                             leaf_valid;
  tree_beat_t [LEAVES-1:0]                             leaf_beat;
  logic       [LEAVES-1:0]                             leaf_ready;
  logic       [LEAVES-1:0][COUNT_TAG_W-1:0]            gen_tag_q;
  logic       [LEAVES-1:0][      SLOTS-1:0][SEQ_W-1:0] gen_count_q;  // records sent per tag

  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_gen
    logic   [SEQ_W-1:0] seq_q;
    logic               hold_q;
    shape_e             hold_shape_q;
    shape_e             shape;
    logic   [SEQ_W-1:0] records;
    logic               token;

    // A beat that waits keeps its shape, and a long tag is closed before the count wraps.
    always_comb begin
      if (hold_q) shape = hold_shape_q;
      else if (seq_q >= SEQ_LAST) shape = SHAPE_TOKEN;
      else shape = shape_e'(shape_i[leaf]);
    end

    assign leaf_valid[leaf] = hold_q || offer_i[leaf];
    assign records = (shape == SHAPE_TWO) ? SEQ_W'(2) : (shape == SHAPE_TOKEN) ? '0 : SEQ_W'(1);
    assign token = (shape == SHAPE_ONE_TOKEN) || (shape == SHAPE_TOKEN);

    always_comb begin
      leaf_beat[leaf] = '0;
      unique case (shape)
        SHAPE_ONE: begin
          leaf_beat[leaf].valid   = 2'b01;
          leaf_beat[leaf].word[0] = record_word(COL_W'(leaf), TAG_W'(gen_tag_q[leaf]), seq_q);
        end
        SHAPE_TWO: begin
          leaf_beat[leaf].valid = 2'b11;
          leaf_beat[leaf].word[0] = record_word(COL_W'(leaf), TAG_W'(gen_tag_q[leaf]), seq_q);
          leaf_beat[leaf].word[1] =
              record_word(COL_W'(leaf), TAG_W'(gen_tag_q[leaf]), seq_q + 1'b1);
        end
        SHAPE_ONE_TOKEN: begin
          leaf_beat[leaf].valid   = 2'b11;
          leaf_beat[leaf].word[0] = record_word(COL_W'(leaf), TAG_W'(gen_tag_q[leaf]), seq_q);
          leaf_beat[leaf].word[1] = token_word(TAG_W'(gen_tag_q[leaf]));
        end
        default: begin
          leaf_beat[leaf].valid   = 2'b01;
          leaf_beat[leaf].word[0] = token_word(TAG_W'(gen_tag_q[leaf]));
        end
      endcase
    end

    always_ff @(posedge clk_i) begin
      if (!rst_n) begin
        seq_q             <= '0;
        hold_q            <= 1'b0;
        hold_shape_q      <= SHAPE_ONE;
        gen_tag_q[leaf]   <= '0;
        gen_count_q[leaf] <= '0;
      end else begin
        hold_q       <= leaf_valid[leaf] && !leaf_ready[leaf];
        hold_shape_q <= shape;
        if (leaf_valid[leaf] && leaf_ready[leaf]) begin
          if (token) begin
            gen_count_q[leaf][gen_tag_q[leaf][SLOT_W-1:0]] <= seq_q + records;
            gen_tag_q[leaf] <= gen_tag_q[leaf] + 1'b1;
            seq_q <= '0;
          end else begin
            seq_q <= seq_q + records;
          end
        end
      end
    end
  end

  // DESIGN UNDER PROOF
  // The order proof runs without a flush. The flush is checked by the
  // assertions of the node and by the chain test.
  logic       root_valid;
  tree_beat_t root;

  if (LEAVES == 2) begin : g_node
    omr_merge_node u_dut (
        .clk_i        (clk_i),
        .rst_ni       (rst_n),
        .flush_i      (1'b0),
        .left_valid_i (leaf_valid[0]),
        .left_i       (leaf_beat[0]),
        .left_ready_o (leaf_ready[0]),
        .right_valid_i(leaf_valid[1]),
        .right_i      (leaf_beat[1]),
        .right_ready_o(leaf_ready[1]),
        .out_valid_o  (root_valid),
        .out_o        (root),
        .out_ready_i  (root_ready_i),
        .seu_o        ()
    );
  end else begin : g_tree
    omr_merge_tree #(
        .CORE_COLS(LEAVES)
    ) u_dut (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .flush_i     ('0),
        .leaf_valid_i(leaf_valid),
        .leaf_i      (leaf_beat),
        .leaf_ready_o(leaf_ready),
        .root_valid_o(root_valid),
        .root_o      (root),
        .root_ready_i(root_ready_i),
        .seu_o       ()
    );
  end

  // ROOT CHECKER
  logic [COUNT_TAG_W-1:0] check_tag_q;
  logic [COUNT_TAG_W-1:0] check_tag_d;
  logic [COL_W-1:0] floor_q;  // lowest column still allowed in this tag
  logic [COL_W-1:0] floor_d;
  logic [LEAVES-1:0][SEQ_W-1:0] seen_q;
  logic [LEAVES-1:0][SEQ_W-1:0] seen_d;
  logic fire;
  logic order_ok;  // tag, column order and place of every word
  logic count_ok;  // every leaf finished the tag before its token
  logic shape_ok;
  logic lead_ok;
  logic stable_ok;
  logic waiting_q;
  tree_beat_t waiting_beat_q;

  assign fire = root_valid && root_ready_i;

  always_comb begin
    logic [COL_W-1:0] column;
    check_tag_d = check_tag_q;
    floor_d     = floor_q;
    seen_d      = seen_q;
    order_ok    = 1'b1;
    count_ok    = 1'b1;
    for (int slot = 0; slot < 2; slot++) begin
      column = KEY_ONLY ? COL_W'(root.word[slot].column[LEAF_W-1:0]) : root.word[slot].column;
      if (fire && root.valid[slot]) begin
        if (root.word[slot].token) begin
          order_ok = order_ok && same_word(root.word[slot], token_word(TAG_W'(check_tag_d)));
          for (int leaf = 0; leaf < LEAVES; leaf++) begin
            count_ok = count_ok && (gen_tag_q[leaf] != check_tag_d)
                && (seen_d[leaf] == gen_count_q[leaf][check_tag_d[SLOT_W-1:0]]);
          end
          check_tag_d = check_tag_d + 1'b1;
          floor_d     = '0;
          seen_d      = '0;
        end else if (column >= COL_W'(LEAVES)) begin
          order_ok = 1'b0;
        end else begin
          order_ok = order_ok && (column >= floor_d) &&
              same_word(root.word[slot], record_word(column, TAG_W'(check_tag_d), seen_d[column]));
          floor_d = column;
          seen_d[column] = seen_d[column] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    lead_ok = 1'b1;
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      lead_ok = lead_ok && (COUNT_TAG_W'(gen_tag_q[leaf] - check_tag_q) < COUNT_TAG_W'(SLOTS));
    end
  end

  assign shape_ok = !root_valid || (root.valid[0] && !(root.word[0].token && root.valid[1]));
  assign stable_ok = !waiting_q || (root_valid && root.valid == waiting_beat_q.valid && same_word(
      root.word[0], waiting_beat_q.word[0]
  ) && (!root.valid[1] || same_word(
      root.word[1], waiting_beat_q.word[1]
  )));

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      check_tag_q <= '0;
      floor_q     <= '0;
      seen_q      <= '0;
      waiting_q   <= 1'b0;
    end else begin
      check_tag_q    <= check_tag_d;
      floor_q        <= floor_d;
      seen_q         <= seen_d;
      waiting_q      <= root_valid && !root_ready_i;
      waiting_beat_q <= root;
    end
  end

  // PROPERTIES
`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      assert (order_ok);
      assert (count_ok);
      assert (shape_ok);
      assert (lead_ok);
      assert (stable_ok);
    end
  end
`else
  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_n) order_ok);
  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_n) count_ok);
  a_shape :
  assert property (@(posedge clk_i) disable iff (!rst_n) shape_ok);
  a_lead :
  assert property (@(posedge clk_i) disable iff (!rst_n) lead_ok);
  a_stable :
  assert property (@(posedge clk_i) disable iff (!rst_n) stable_ok);
`endif

endmodule
