// Trigger manager tag harness under random stimulus, so its properties also run as SVA.
module tb_formal_sva_trigger_tags;
  import omr_pkg::*;

  localparam int unsigned CYCLES = 400_000;
  localparam int unsigned NUM_TAGS = 8;

  logic                         clk = 1'b0;
  int unsigned                  cycle;
  int unsigned                  trigger_percent;
  int unsigned                  release_percent;
  int unsigned                  ready_percent;
  logic                         trigger_request;
  logic        [ PATTERN_W-1:0] pattern;
  logic        [TRIG_TAG_W-1:0] trigger_tag;
  logic                         ecr_request;
  logic                         bcr_request;
  logic        [ LATENCY_W-1:0] latency;
  logic                         desc_ready;
  logic                         release_request;
  logic        [     TAG_W-1:0] release_pick;
  logic                         recover_request;
  logic                         lost;
  logic                         tw_enable;
  int unsigned                  recover_permille;
  int unsigned                  tag_broadcasts;
  int unsigned                  releases;
  int unsigned                  empty_events;
  int unsigned                  flushes;
  int unsigned                  held_slots;  // issue slots inside a recovery window

  always #1 clk = ~clk;

  omr_trigger_tag_harness #(
      .NUM_TAGS   (NUM_TAGS),
      .MAX_LATENCY(100)
  ) u_harness (
      .clk_i            (clk),
      .trigger_request_i(trigger_request),
      .pattern_i        (pattern),
      .trigger_tag_i    (trigger_tag),
      .ecr_request_i    (ecr_request),
      .bcr_request_i    (bcr_request),
      .latency_i        (latency),
      .desc_ready_i     (desc_ready),
      .release_request_i(release_request),
      .release_pick_i   (release_pick),
      .recover_request_i(recover_request),
      .lost_i           (lost),
      .tw_enable_i      (tw_enable)
  );

  always @(posedge clk) begin
    int unsigned pick;
    trigger_request <= $urandom_range(99) < trigger_percent;
    pattern         <= PATTERN_W'($urandom);
    trigger_tag     <= TRIG_TAG_W'($urandom);
    ecr_request     <= $urandom_range(199) == 0;
    bcr_request     <= $urandom_range(199) == 0;
    desc_ready      <= $urandom_range(99) < ready_percent;
    release_request <= $urandom_range(99) < release_percent;
    pick = $urandom_range(NUM_TAGS - 1);
    for (int step = 0; step < NUM_TAGS; step++) begin
      if (u_harness.allocated_q[(pick+step)%NUM_TAGS]) begin
        pick = (pick + step) % NUM_TAGS;
        break;
      end
    end
    release_pick    <= TAG_W'(pick);
    recover_request <= $urandom_range(999) < recover_permille;
    lost            <= 1'($urandom);
    tw_enable       <= 1'($urandom);
    if (u_harness.rst_n) begin
      if (u_harness.bcast.trig_valid) tag_broadcasts++;
      if (u_harness.release_valid) releases++;
      if (u_harness.empty_event) empty_events++;
      if (u_harness.bcast.flush) flushes++;
      if (u_harness.empty_event && u_harness.window_last_q) held_slots++;
    end
  end

  initial begin
    bit quiet;
    quiet = 1'b0;
    latency = LATENCY_W'(40);
    trigger_percent = 50;
    release_percent = 5;
    ready_percent = 50;
    recover_permille = 5;
    while (cycle < CYCLES) begin
      @(posedge clk);
      cycle++;
      if (cycle % 4000 == 0) begin
        trigger_percent = $urandom_range(100, 10);
        release_percent = $urandom_range(30, 1);
        ready_percent = $urandom_range(100, 0);
        latency = LATENCY_W'($urandom_range(100, MIN_LATENCY));
        recover_permille = $urandom_range(40, 0);
      end
    end
    $display("%0d tagged broadcasts, %0d releases, %0d empty events, %0d flushes, %0d held slots",
             tag_broadcasts, releases, empty_events, flushes, held_slots);
    if (tag_broadcasts < 1000 || releases < 1000 || empty_events < 100 || flushes < 100
        || held_slots < 100) begin
      $display("FAIL: too little traffic");
      quiet = 1'b1;
    end
    if (!quiet) $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(4 * CYCLES + 1000);
    $fatal(1, "watchdog: simulation did not finish");
  end

endmodule
