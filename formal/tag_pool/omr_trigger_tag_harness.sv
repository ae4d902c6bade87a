// Proof harness of the trigger manager: tags on the broadcast against a model of the allocated set.
`include "omr_assert.svh"

module omr_trigger_tag_harness
  import omr_pkg::*;
#(
    parameter int unsigned NUM_TAGS    = 8,
    parameter int unsigned MAX_LATENCY = 100
) (
    input logic                  clk_i,
    input logic                  trigger_request_i,
    input logic [ PATTERN_W-1:0] pattern_i,
    input logic [TRIG_TAG_W-1:0] trigger_tag_i,
    input logic                  ecr_request_i,
    input logic                  bcr_request_i,
    input logic [ LATENCY_W-1:0] latency_i,
    input logic                  desc_ready_i,
    input logic                  release_request_i,
    input logic [     TAG_W-1:0] release_pick_i,
    input logic                  recover_request_i,
    input logic                  lost_i,
    input logic                  tw_enable_i
);

  localparam logic [PHASE_W-1:0] PULSE_PHASE = PHASE_W'(DECODE_DELAY - 1);
  localparam int unsigned FRAME_CROSSINGS = PATTERN_W - 1;  // pulse slots a frame keeps busy
  localparam logic [PHASE_W-1:0] FLUSH_PHASE = PHASE_W'(5);
  localparam int unsigned TRAVEL_W = $clog2(BCAST_LATENCY + 1);

  // RESET
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_n = started_q;

  function automatic logic [TAG_W-1:0] lowest(logic [NUM_TAGS-1:0] tags);
    lowest = '0;
    for (int tag = NUM_TAGS - 1; tag >= 0; tag--) begin
      if (tags[tag]) lowest = TAG_W'(tag);
    end
  endfunction

  // LEGAL COMMAND PULSES
  // Pulses come in the pulse phase only, and a trigger frame is issued in
  // full before the next trigger or reset command arrives.
  logic [  PHASE_W-1:0] phase;
  logic [          1:0] frame_busy_q;
  logic                 pulse_slot;
  logic                 trigger_valid;
  logic                 ecr;
  logic                 bcr;
  logic [LATENCY_W-1:0] latency;

  assign pulse_slot = rst_n && phase == PULSE_PHASE && frame_busy_q == '0;
  assign trigger_valid = pulse_slot && trigger_request_i && pattern_i != '0;
  assign ecr = pulse_slot && !trigger_valid && ecr_request_i;
  assign bcr = pulse_slot && !trigger_valid && bcr_request_i;
  assign latency = (latency_i >= LATENCY_W'(MIN_LATENCY) && latency_i <= LATENCY_W'(MAX_LATENCY))
      ? latency_i : LATENCY_W'(MIN_LATENCY);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      frame_busy_q <= '0;
    end else if (trigger_valid) begin
      frame_busy_q <= 2'(FRAME_CROSSINGS);
    end else if (phase == PULSE_PHASE && frame_busy_q != '0) begin
      frame_busy_q <= frame_busy_q - 1'b1;
    end
  end

  // MODEL OF THE ALLOCATED SET
  // A tag counts as allocated from the clock after it is broadcast. Only
  // allocated tags are released.
  bcast_t                bcast;
  logic   [NUM_TAGS-1:0] allocated_q;
  logic   [NUM_TAGS-1:0] allocated_d;
  logic   [NUM_TAGS-1:0] free_last_q;
  logic   [NUM_TAGS-1:0] free_before_q;  // free set two clocks ago
  logic   [         1:0] age_q;  // clocks since reset, saturating
  logic                  release_valid;

  assign release_valid = release_request_i && 32'(release_pick_i) < NUM_TAGS
      && allocated_q[release_pick_i];

  always_comb begin
    allocated_d = allocated_q;
    if (bcast.trig_valid && 32'(bcast.trig_tag) < NUM_TAGS) allocated_d[bcast.trig_tag] = 1'b1;
    if (release_valid) allocated_d[release_pick_i] = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q   <= '0;
      free_last_q   <= '0;
      free_before_q <= '0;
      age_q         <= '0;
    end else begin
      allocated_q   <= allocated_d;
      free_last_q   <= ~allocated_q;
      free_before_q <= free_last_q;
      if (age_q != '1) age_q <= age_q + 1'b1;
    end
  end

  // RECOVERY WINDOW
  // A recovery starts only when the previous one has reached the matrix, as
  // the builder guarantees. The window runs from R to A, the flush is due in
  // the first phase 5 after R, and A is BCAST_LATENCY clocks after that.
  logic                recover;
  logic                waiting_q;  // after R, flush not yet launched
  logic                travel_q;  // flush launched, not yet at A
  logic [TRAVEL_W-1:0] travel_count_q;
  logic                window;
  logic                window_last_q;  // window one clock ago, where a broadcast tag was taken
  logic                at_a;

  assign at_a = travel_q && travel_count_q == TRAVEL_W'(BCAST_LATENCY);
  assign recover = rst_n && recover_request_i && !waiting_q && !travel_q;
  assign window = recover || waiting_q || travel_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q      <= 1'b0;
      travel_q       <= 1'b0;
      travel_count_q <= '0;
      window_last_q  <= 1'b0;
    end else begin
      window_last_q <= window;
      if (bcast.flush) begin
        waiting_q      <= 1'b0;
        travel_q       <= 1'b1;
        travel_count_q <= TRAVEL_W'(1);
      end else begin
        if (recover) waiting_q <= 1'b1;
        if (at_a) travel_q <= 1'b0;
        else if (travel_q) travel_count_q <= travel_count_q + 1'b1;
      end
    end
  end

  // DESIGN UNDER PROOF
  logic                     desc_valid;
  event_desc_t              desc;
  logic                     desc_coalesced;
  logic                     bx_strobe;
  logic                     bx_clk;
  logic                     empty_event;
  logic        [L1ID_W-1:0] l1id;
  logic        [BCID_W-1:0] bcid;
  logic                     seu;
  logic                     flush_ahead;

  omr_trigger_manager #(
      .NUM_TAGS   (NUM_TAGS),
      .MAX_LATENCY(MAX_LATENCY)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .phase_o          (phase),
      .bx_strobe_o      (bx_strobe),
      .bx_clk_o         (bx_clk),
      .trigger_valid_i  (trigger_valid),
      .trigger_pattern_i(pattern_i),
      .trigger_tag_i    (trigger_tag_i),
      .ecr_i            (ecr),
      .bcr_i            (bcr),
      .latency_i        (latency),
      .lost_i           (lost_i),
      .tw_enable_i      (tw_enable_i),
      .bcast_o          (bcast),
      .desc_valid_o     (desc_valid),
      .desc_o           (desc),
      .desc_coalesced_o (desc_coalesced),
      .desc_ready_i     (desc_ready_i),
      .release_valid_i  (release_valid),
      .release_tag_i    (release_pick_i),
      .desc_count_o     (),
      .recover_i        (recover),
      .flush_ahead_o    (flush_ahead),
      .empty_event_o    (empty_event),
      .l1id_o           (l1id),
      .bcid_o           (bcid),
      .seu_o            (seu)
  );

  // CHECKS
  // A broadcast tag was taken on the edge before it shows, from the offer of
  // the clock before that, so it is the lowest tag free two clocks earlier.
  // Issue slots are a crossing apart, so no other take falls in between.
  logic             exclusive_ok;
  logic             lowest_ok;
  logic             held_ok;  // no tag taken from R to A
  logic             launch_ok;  // flush in the first phase 5 after R, one clock long
  logic             ahead_ok;
  logic [TAG_W-1:0] lowest_before;
  logic [TAG_W-1:0] lowest_now;
  logic             tag_check;  // a tag broadcast two clocks or more after reset

  assign lowest_before = lowest(free_before_q);
  assign lowest_now = lowest(~allocated_q);
  assign tag_check = bcast.trig_valid && age_q >= 2'd2;
  assign exclusive_ok = !bcast.trig_valid
      || (32'(bcast.trig_tag) < NUM_TAGS && !allocated_q[bcast.trig_tag]);
  assign lowest_ok = !tag_check || (free_before_q != '0 && bcast.trig_tag == lowest_before);
  assign held_ok = !(bcast.trig_valid && window_last_q);
  assign launch_ok = bcast.flush == (waiting_q && phase == FLUSH_PHASE);
  assign ahead_ok = flush_ahead == (travel_q && travel_count_q == TRAVEL_W'(BCAST_LATENCY - 1));

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_n) begin
      assert (exclusive_ok);
      assert (lowest_ok);
      assert (held_ok);
      assert (launch_ok);
      assert (ahead_ok);
    end
  end
`else
  `OMR_ASSERT(a_exclusive,
              bcast.trig_valid |-> 32'(bcast.trig_tag) < NUM_TAGS && !allocated_q[bcast.trig_tag],
              clk_i, rst_n)
  `OMR_ASSERT(a_lowest_free, tag_check |-> $past(allocated_q, 2) != '1, clk_i, rst_n)
  `OMR_ASSERT(a_lowest, tag_check |-> bcast.trig_tag == $past(lowest_now, 2), clk_i, rst_n)
  `OMR_ASSERT(a_held, held_ok, clk_i, rst_n)
  `OMR_ASSERT(a_launch, launch_ok, clk_i, rst_n)
  `OMR_ASSERT(a_ahead, ahead_ok, clk_i, rst_n)
`endif

endmodule
