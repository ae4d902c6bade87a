// Proof harness of the tag pool: legal takes and releases against a model of the allocated set.
`include "omr_assert.svh"

module omr_tag_pool_harness
  import omr_pkg::*;
#(
    parameter int unsigned NUM_TAGS = 8
) (
    input logic             clk_i,
    input logic             take_request_i,
    input logic             hold_i,
    input logic             release_request_i,
    input logic [TAG_W-1:0] release_pick_i
);

  // RESET
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_n = started_q;

  // MODEL OF THE ALLOCATED SET
  logic [NUM_TAGS-1:0] allocated_q;
  logic [NUM_TAGS-1:0] allocated_d;
  logic [NUM_TAGS-1:0] free_last_q;  // free set one clock ago
  logic                settled_q;  // one clock past reset

  function automatic logic [TAG_W-1:0] lowest(logic [NUM_TAGS-1:0] tags);
    lowest = '0;
    for (int tag = NUM_TAGS - 1; tag >= 0; tag--) begin
      if (tags[tag]) lowest = TAG_W'(tag);
    end
  endfunction

  // LEGAL STIMULUS
  // Takes follow the issue-slot contract of the pool: only with a tag on
  // offer and never on two clocks in a row. Only allocated tags are released.
  // The hold is free, as in a recovery, where releases go on under it.
  logic             take;
  logic             take_q;
  logic             release_valid;
  logic             free_valid;
  logic [TAG_W-1:0] free_tag;
  logic             seu;

  assign take = take_request_i && free_valid && !take_q;
  assign release_valid = release_request_i && 32'(release_pick_i) < NUM_TAGS
      && allocated_q[release_pick_i];

  always_comb begin
    allocated_d = allocated_q;
    if (take && 32'(free_tag) < NUM_TAGS) allocated_d[free_tag] = 1'b1;
    if (release_valid) allocated_d[release_pick_i] = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
      free_last_q <= '0;
      settled_q   <= 1'b0;
      take_q      <= 1'b0;
    end else begin
      allocated_q <= allocated_d;
      free_last_q <= ~allocated_q;
      settled_q   <= 1'b1;
      take_q      <= take;
    end
  end

  // DESIGN UNDER PROOF
  omr_tag_pool #(
      .NUM_TAGS(NUM_TAGS)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .take_i         (take),
      .hold_i         (hold_i),
      .release_valid_i(release_valid),
      .release_tag_i  (release_pick_i),
      .free_valid_o   (free_valid),
      .free_tag_o     (free_tag),
      .seu_o          (seu)
  );

  // CHECKS
  // The offer is registered, so it shows the lowest tag that was free one
  // clock earlier. That also makes a tag released on one edge available from
  // the second edge after it. A hold takes the offer away in its own clock
  // and nowhere else, so tags released under it are offered right after.
  logic             exclusive_ok;
  logic             range_ok;
  logic             offer_ok;
  logic             hold_ok;
  logic [TAG_W-1:0] lowest_last;
  logic [TAG_W-1:0] lowest_now;

  assign lowest_last = lowest(free_last_q);
  assign lowest_now = lowest(~allocated_q);
  assign exclusive_ok = !take || (32'(free_tag) < NUM_TAGS && !allocated_q[free_tag]);
  assign range_ok = !free_valid || 32'(free_tag) < NUM_TAGS;
  assign offer_ok = !settled_q || (free_valid == (!hold_i && free_last_q != '0)
      && (!free_valid || free_tag == lowest_last));
  assign hold_ok = !hold_i || (!free_valid && !take);

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_n) begin
      assert (exclusive_ok);
      assert (range_ok);
      assert (offer_ok);
      assert (hold_ok);
      assert (!seu);
    end
  end
`else
  `OMR_ASSERT(a_exclusive, take |-> 32'(free_tag) < NUM_TAGS && !allocated_q[free_tag], clk_i,
              rst_n)
  `OMR_ASSERT(a_range, free_valid |-> 32'(free_tag) < NUM_TAGS, clk_i, rst_n)
  `OMR_ASSERT(a_offer, settled_q |-> free_valid == (!hold_i && $past(allocated_q) != '1), clk_i,
              rst_n)
  `OMR_ASSERT(a_hold, hold_i |-> !free_valid && !take, clk_i, rst_n)
  `OMR_ASSERT(a_offer_lowest, settled_q && free_valid |-> free_tag == $past(lowest_now), clk_i,
              rst_n)
  `OMR_ASSERT(a_no_upset, !seu, clk_i, rst_n)
`endif

endmodule
