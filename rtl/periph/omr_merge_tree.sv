// Merge tree that joins the column buffers into one stream sorted by column within each tag.
`include "omr_assert.svh"

module omr_merge_tree
  import omr_pkg::*;
#(
    parameter int unsigned CORE_COLS = 56
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic       [CORE_COLS-1:0] flush_i,       // watchdog recovery, by column
    input  logic       [CORE_COLS-1:0] leaf_valid_i,
    input  tree_beat_t [CORE_COLS-1:0] leaf_i,
    output logic       [CORE_COLS-1:0] leaf_ready_o,
    output logic                       root_valid_o,
    output tree_beat_t                 root_o,
    input  logic                       root_ready_i,
    output logic                       seu_o
);

  `OMR_ASSERT_INIT(a_core_cols, CORE_COLS >= 1 && CORE_COLS <= MAX_CORE_COLS)

  // LINK NUMBERING
  // Level l holds ceil(CORE_COLS / 2^l) links, lowest column first. An odd
  // last link of a level passes up unchanged and becomes a right child
  // further up, so the column order is kept at every count.
  localparam int unsigned LEVELS = (CORE_COLS > 1) ? $clog2(CORE_COLS) : 0;

  function automatic int unsigned links_at(int unsigned level);
    return (CORE_COLS + (1 << level) - 1) >> level;
  endfunction

  function automatic int unsigned level_base(int unsigned level);
    int unsigned base;
    base = 0;
    for (int unsigned l = 0; l < level; l++) begin
      base += links_at(l);
    end
    return base;
  endfunction

  localparam int unsigned LINKS = level_base(LEVELS + 1);
  localparam int unsigned ROOT = LINKS - 1;

  logic       link_valid[LINKS];
  logic       link_ready[LINKS];
  tree_beat_t link_beat [LINKS];
  logic       link_seu  [LINKS];  // node corrections, by output link

  // LEAVES
  for (genvar column = 0; column < CORE_COLS; column++) begin : g_leaf
    assign link_valid[column]   = leaf_valid_i[column];
    assign link_beat[column]    = leaf_i[column];
    assign leaf_ready_o[column] = link_ready[column];
    assign link_seu[column]     = 1'b0;
  end

  // NODES
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned IN_BASE = level_base(level);
    localparam int unsigned OUT_BASE = level_base(level + 1);
    localparam int unsigned INPUTS = links_at(level);
    localparam int unsigned OUTPUTS = links_at(level + 1);

    for (genvar index = 0; index < OUTPUTS; index++) begin : g_link
      localparam int unsigned LEFT = IN_BASE + 2 * index;
      localparam int unsigned RIGHT = LEFT + 1;
      localparam int unsigned OUT = OUT_BASE + index;
      localparam int unsigned FIRST_COLUMN = (2 * index) << level;  // flush copy of the node

      if (2 * index + 1 < INPUTS) begin : g_node
        omr_merge_node u_node (
            .clk_i        (clk_i),
            .rst_ni       (rst_ni),
            .flush_i      (flush_i[FIRST_COLUMN]),
            .left_valid_i (link_valid[LEFT]),
            .left_i       (link_beat[LEFT]),
            .left_ready_o (link_ready[LEFT]),
            .right_valid_i(link_valid[RIGHT]),
            .right_i      (link_beat[RIGHT]),
            .right_ready_o(link_ready[RIGHT]),
            .out_valid_o  (link_valid[OUT]),
            .out_o        (link_beat[OUT]),
            .out_ready_i  (link_ready[OUT]),
            .seu_o        (link_seu[OUT])
        );
      end else begin : g_pass
        assign link_valid[OUT]  = link_valid[LEFT];
        assign link_beat[OUT]   = link_beat[LEFT];
        assign link_ready[LEFT] = link_ready[OUT];
        assign link_seu[OUT]    = 1'b0;
      end
    end
  end

  // ROOT
  assign root_valid_o = link_valid[ROOT];
  assign root_o = link_beat[ROOT];
  assign link_ready[ROOT] = root_ready_i;

  // CORRECTIONS
  logic [LINKS-1:0] node_seu;

  always_comb begin
    for (int link = 0; link < LINKS; link++) begin
      node_seu[link] = link_seu[link];
    end
  end

  omr_seu_gather #(
      .WIDTH(LINKS)
  ) u_seu_gather (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .seu_i (node_seu),
      .seu_o (seu_o)
  );

  // ASSERTIONS
  logic root_waits;

  assign root_waits = root_valid_o && !root_ready_i;

  `OMR_ASSERT(a_root_held, root_waits && !flush_i[0] |=> root_valid_o && $stable(root_o.valid),
              clk_i, rst_ni)
  `OMR_ASSERT(a_root_stable, root_waits && !flush_i[0] |=> $stable(root_o.word[0]), clk_i, rst_ni)
  `OMR_ASSERT(a_flush_together, flush_i == '0 || flush_i == '1, clk_i, rst_ni)
  `OMR_ASSERT(a_flush_empties, flush_i[0] |=> !root_valid_o, clk_i, rst_ni)
  `OMR_ASSERT(a_root_shape,
              !root_valid_o || (root_o.valid[0] && !(root_o.word[0].token && root_o.valid[1])),
              clk_i, rst_ni)

endmodule
