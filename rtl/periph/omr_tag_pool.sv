// Pool of internal tags with a registered lowest-free search.
`include "omr_assert.svh"

module omr_tag_pool
  import omr_pkg::*;
#(
    parameter int unsigned NUM_TAGS = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             take_i,           // allocate free_tag_o
    input  logic             hold_i,           // offer no tag
    input  logic             release_valid_i,
    input  logic [TAG_W-1:0] release_tag_i,
    output logic             free_valid_o,
    output logic [TAG_W-1:0] free_tag_o,
    output logic             seu_o
);

  localparam int unsigned LEVELS = $clog2(NUM_TAGS);
  localparam int unsigned LEAVES = 1 << LEVELS;

  `OMR_ASSERT_INIT(a_num_tags, NUM_TAGS >= 8 && NUM_TAGS <= MAX_TAGS)

  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
  } candidate_t;

  // FREE BITS
  logic [NUM_TAGS-1:0] free_q;
  logic [NUM_TAGS-1:0] free_d;
  logic [  LEAVES-1:0] free_padded;
  logic [NUM_TAGS-1:0] take_mask;
  logic [NUM_TAGS-1:0] release_mask;
  logic                free_corrected;

  always_comb begin
    take_mask    = '0;
    release_mask = '0;
    if (take_i) begin
      take_mask[free_tag_o[LEVELS-1:0]] = 1'b1;
    end
    if (release_valid_i) begin
      release_mask[release_tag_i[LEVELS-1:0]] = 1'b1;
    end
  end

  assign free_padded = LEAVES'(free_q);
  assign free_d = (free_q & ~take_mask) | release_mask;

  omr_tmr_reg #(
      .WIDTH      (NUM_TAGS),
      .RESET_VALUE('1)
  ) u_free_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (free_d),
      .q_o        (free_q),
      .corrected_o(free_corrected)
  );

  // LOWEST FREE TAG
  // A balanced tree of two-input pickers keeps the search to LEVELS mux stages.
  // Its result is registered, so it lags the free bits by one clock. Takes are
  // at least two clocks apart, which the issue slot guarantees.
  logic [LEVELS:0][LEAVES-1:0]            node_valid;
  logic [LEVELS:0][LEAVES-1:0][TAG_W-1:0] node_tag;

  assign node_valid[0] = free_padded;

  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    assign node_tag[0][leaf] = TAG_W'(leaf);
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    for (genvar node = 0; node < LEAVES; node++) begin : g_node
      if (node < (LEAVES >> (level + 1))) begin : g_pick
        logic left_valid;
        assign left_valid = node_valid[level][2*node];
        assign node_valid[level+1][node] = left_valid || node_valid[level][2*node+1];
        assign node_tag[level+1][node] = left_valid ? node_tag[level][2*node]
                                                    : node_tag[level][2*node+1];
      end else begin : g_unused
        assign node_valid[level+1][node] = 1'b0;
        assign node_tag[level+1][node]   = '0;
      end
    end
  end

  candidate_t candidate_q;
  candidate_t candidate_d;
  logic       candidate_corrected;

  assign candidate_d.valid = node_valid[LEVELS][0];
  assign candidate_d.tag   = node_tag[LEVELS][0];

  omr_tmr_reg #(
      .WIDTH($bits(candidate_t))
  ) u_candidate_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (candidate_d),
      .q_o        (candidate_q),
      .corrected_o(candidate_corrected)
  );

  // The hold gates only the offer, so releases and the search go on under it.
  assign free_valid_o = candidate_q.valid && !hold_i;
  assign free_tag_o   = candidate_q.tag;
  assign seu_o        = free_corrected || candidate_corrected;

  // CHECKS
  `OMR_ASSERT(a_take_needs_tag, take_i |-> free_valid_o, clk_i, rst_ni)
  `OMR_ASSERT(a_no_take_held, hold_i |-> !take_i, clk_i, rst_ni)
  `OMR_ASSERT(a_take_spacing, take_i |=> !take_i, clk_i, rst_ni)
  `OMR_ASSERT(a_candidate_free, free_valid_o && !$past(take_i)
                                |-> free_padded[free_tag_o[LEVELS-1:0]], clk_i, rst_ni)
  `OMR_ASSERT(a_release_range, release_valid_i |-> 32'(release_tag_i) < NUM_TAGS, clk_i, rst_ni)
  `OMR_ASSERT(a_release_in_flight, release_valid_i |-> !free_padded[release_tag_i[LEVELS-1:0]],
              clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_take_known, take_i, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_hold_known, hold_i, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_release_known, release_valid_i, clk_i, rst_ni)

endmodule
