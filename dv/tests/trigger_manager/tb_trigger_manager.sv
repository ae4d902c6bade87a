// Trigger and tag manager against its reference model, scenario by scenario.
`define TM_UPSET(path, copy, index) \
  case (copy) \
    0: path.u_copy_a.value_q[(index) % $bits(path.u_copy_a.value_q)] = \
        ~path.u_copy_a.value_q[(index) % $bits(path.u_copy_a.value_q)]; \
    1: path.u_copy_b.value_q[(index) % $bits(path.u_copy_b.value_q)] = \
        ~path.u_copy_b.value_q[(index) % $bits(path.u_copy_b.value_q)]; \
    default: path.u_copy_c.value_q[(index) % $bits(path.u_copy_c.value_q)] = \
        ~path.u_copy_c.value_q[(index) % $bits(path.u_copy_c.value_q)]; \
  endcase

// The message is formatted only on a failure.
`define TM_CHECK(condition, message) \
  begin \
    checks++; \
    if (!(condition)) begin \
      errors++; \
      if (errors <= 20) $display("FAIL at cycle %0d: %s", cycle, message); \
    end \
  end

module tb_trigger_manager;
  import omr_pkg::*;
  import tm_model_pkg::*;

  parameter int unsigned NUM_TAGS = 32;
  parameter int unsigned MAX_LATENCY = 500;

  localparam longint WATCHDOG_CLOCKS = 4_000_000;
  localparam int UPSET_TARGETS = 13;
  localparam int LAUNCH_SAMPLE_PHASE = 5;  // the regions sample in phase 5, one crossing later

  typedef enum int {
    FRAME_IDLE,
    FRAME_TRIGGER,
    FRAME_ECR,
    FRAME_BCR
  } frame_kind_e;

  typedef struct {
    frame_kind_e         kind;
    bit [PATTERN_W-1:0]  pattern;
    bit [TRIG_TAG_W-1:0] trigger_tag;
  } frame_cmd_t;

  typedef struct {
    longint due;
    int     tag;
  } release_t;

  // DUT
  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  logic        [     PHASE_W-1:0] phase;
  logic                           bx_strobe;
  logic                           bx_clk;
  logic                           trigger_valid = 1'b0;
  logic        [   PATTERN_W-1:0] trigger_pattern = '0;
  logic        [  TRIG_TAG_W-1:0] trigger_tag = '0;
  logic                           ecr = 1'b0;
  logic                           bcr = 1'b0;
  logic        [   LATENCY_W-1:0] latency = LATENCY_W'(MAX_LATENCY);
  logic                           lost = 1'b0;
  logic                           tw_enable = 1'b0;
  bcast_t                         bcast;
  logic                           desc_valid;
  event_desc_t                    desc;
  logic                           desc_coalesced;
  logic                           desc_ready = 1'b0;
  logic                           release_valid = 1'b0;
  logic        [       TAG_W-1:0] release_tag = '0;
  logic        [FIFO_COUNT_W-1:0] desc_count;
  logic                           recover = 1'b0;
  logic                           flush_ahead;
  logic                           empty_event;
  logic        [      L1ID_W-1:0] l1id;
  logic        [      BCID_W-1:0] bcid;
  logic                           seu;

  always #5 clk = ~clk;

  omr_trigger_manager #(
      .NUM_TAGS   (NUM_TAGS),
      .MAX_LATENCY(MAX_LATENCY)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .phase_o          (phase),
      .bx_strobe_o      (bx_strobe),
      .bx_clk_o         (bx_clk),
      .trigger_valid_i  (trigger_valid),
      .trigger_pattern_i(trigger_pattern),
      .trigger_tag_i    (trigger_tag),
      .ecr_i            (ecr),
      .bcr_i            (bcr),
      .latency_i        (latency),
      .lost_i           (lost),
      .tw_enable_i      (tw_enable),
      .bcast_o          (bcast),
      .desc_valid_o     (desc_valid),
      .desc_o           (desc),
      .desc_coalesced_o (desc_coalesced),
      .desc_ready_i     (desc_ready),
      .release_valid_i  (release_valid),
      .release_tag_i    (release_tag),
      .desc_count_o     (desc_count),
      .recover_i        (recover),
      .flush_ahead_o    (flush_ahead),
      .empty_event_o    (empty_event),
      .l1id_o           (l1id),
      .bcid_o           (bcid),
      .seu_o            (seu)
  );

  // BOOKKEEPING
  tm_model                  model;
  longint                   cycle = 0;
  longint                   checks = 0;
  int                       errors = 0;
  bit                       in_reset = 1'b1;
  int                       reset_request = 0;  // clocks of reset still to apply
  int                       reset_delay = 5;
  bit                       seu_expected = 1'b0;
  int                       upsets = 0;
  int                       upset_target = -1;

  // stimulus knobs, set by the scenarios
  int                       ready_percent = 100;
  bit                       release_hold = 1'b0;
  int                       release_min = 8;
  int                       release_max = 64;
  int                       recover_permille = 0;  // chance per clock of a recovery
  int                       frame_offset = 0;
  frame_cmd_t               frames                                                   [       $];
  release_t                 releases                                                 [       $];

  // independent checks
  bit                       in_flight                                                [MAX_TAGS];
  bit                       expire_seen = 1'b0;
  logic       [STAMP_W-1:0] expire_last;
  bit                       l1id_started = 1'b0;
  logic       [ L1ID_W-1:0] l1id_last;
  int                       ecr_groups = 0;
  int                       restarts_seen = 0;
  bit                       ecr_last = 1'b0;  // last frame sent was an ECR

  // lost-hit flag, knobs and a second expectation kept by unwrapped crossing
  int                       lost_percent = 25;
  int                       tw_mode = 2;  // association off, on, or random per clock
  bit                       lost_driven                                              [longint];
  longint                   flag_floor = -1;  // crossings up to here are flagged
  bit                       floor_by_set = 1'b0;
  int                       latency_seen = -1;
  bit                       set_pending = 1'b0;
  bit                       lost_expected                                            [       $];
  int                       before_reset_events = 0;
  int                       set_edge_flagged = 0;  // crossing w-4, own bit clear
  int                       set_edge_own = 0;  // crossing w-3
  longint                   same_write_crossing = -1;
  int                       same_write_events = 0;

  // OUTPUT CHECKS
  task automatic check_reset_outputs();
    `TM_CHECK(bcast == '0, "bcast not zero in reset");
    `TM_CHECK(!bx_clk && !bx_strobe, "crossing clock active in reset");
    `TM_CHECK(!desc_valid && !empty_event && !seu && !flush_ahead, "pulse or valid in reset");
  endtask

  task automatic check_outputs();
    bit strobe = (model.phase == PHASES - 1);
    `TM_CHECK(phase == PHASE_W'(model.phase), $sformatf(
              "phase %0d, expected %0d", phase, model.phase));
    `TM_CHECK(bx_clk == (model.phase < PHASES / 2), "bx_clk");
    `TM_CHECK(bx_strobe == strobe && bcast.bx_strobe == strobe, "bx_strobe");
    `TM_CHECK(bcast.sample_strobe == (model.phase == LAUNCH_SAMPLE_PHASE), $sformatf(
              "sample_strobe %0b in phase %0d", bcast.sample_strobe, model.phase));
    if (strobe) begin
      `TM_CHECK(bcast.bx_stamp == STAMP_W'(wrap_stamp(model.crossing + 1)), $sformatf(
                "bx_stamp %0d in crossing %0d", bcast.bx_stamp, model.crossing));
    end
    `TM_CHECK(bcast.expire_valid, "expire_valid low");
    `TM_CHECK(bcast.expire_stamp == STAMP_W'(wrap_stamp(model.expire)), $sformatf(
              "expire_stamp %0d, expected %0d", bcast.expire_stamp, wrap_stamp(model.expire)));
    `TM_CHECK(bcast.trig_valid == model.trig_valid, "trig_valid");
    if (model.trig_valid) begin
      `TM_CHECK(bcast.trig_stamp == STAMP_W'(model.trig_stamp),
                $sformatf("trigger stamp %0d, expected %0d", bcast.trig_stamp, model.trig_stamp))
      `TM_CHECK(bcast.trig_tag == TAG_W'(model.trig_tag),
                $sformatf("trigger tag %0d, expected %0d", bcast.trig_tag, model.trig_tag))
    end
    `TM_CHECK(
        bcast.tot_limit == '0 && !bcast.tw_enable && bcast.tw_threshold == '0 && bcast.pixcfg == '0,
        "overlay fields not zero");
    `TM_CHECK(empty_event == model.empty_event, "empty_event");
    `TM_CHECK(desc_valid == (model.queue.size() > 0), "desc_valid");
    `TM_CHECK(desc_count == FIFO_COUNT_W'(model.queue.size()), $sformatf(
              "desc_count %0d, expected %0d", desc_count, model.queue.size()));
    `TM_CHECK(bcast.flush == model.flush, $sformatf(
              "flush %0b, expected %0b in phase %0d", bcast.flush, model.flush, model.phase));
    `TM_CHECK(flush_ahead == model.flush_ahead, $sformatf(
              "flush_ahead %0b, expected %0b", flush_ahead, model.flush_ahead));
    `TM_CHECK(l1id == model.l1id, $sformatf("l1id %0d, expected %0d", l1id, model.l1id));
    `TM_CHECK(bcid == model.bcid, $sformatf("bcid %0d, expected %0d", bcid, model.bcid));
    `TM_CHECK(seu == seu_expected, $sformatf(
              "seu %0b, expected %0b, upset target %0d", seu, seu_expected, upset_target));

    // expiry never skips a stamp
    if (expire_seen && bcast.expire_stamp != expire_last) begin
      `TM_CHECK(bcast.expire_stamp == expire_last + 1'b1, $sformatf(
                "expiry jumped from %0d to %0d", expire_last, bcast.expire_stamp));
    end
    expire_seen = 1'b1;
    expire_last = bcast.expire_stamp;

    // a broadcast tag is never one still in flight
    if (bcast.trig_valid) begin
      `TM_CHECK(!in_flight[bcast.trig_tag], $sformatf("tag %0d reused in flight", bcast.trig_tag));
      in_flight[bcast.trig_tag] = 1'b1;
    end
  endtask

  // L1IDs of the expanded events run on by one. A restart at zero needs an
  // ECR group (ECRs with no trigger between them) not yet matched by one.
  task automatic check_expanded(event_desc_t entry);
    for (int event_index = 0; event_index < int'(entry.run_count); event_index++) begin
      logic [L1ID_W-1:0] value = entry.l1id + L1ID_W'(event_index);
      if (!l1id_started) begin
        `TM_CHECK(value == '0, $sformatf("first L1ID after reset %0d", value))
      end else if (value != l1id_last + 1'b1) begin
        `TM_CHECK(value == '0 && restarts_seen < ecr_groups,
                  $sformatf("L1ID %0d after %0d, %0d restarts for %0d ECR groups", value,
                            l1id_last, restarts_seen, ecr_groups))
        restarts_seen++;
      end
      l1id_started = 1'b1;
      l1id_last = value;
    end
  endtask

  // LOST-HIT FLAG BY CROSSING
  // The ring holds bit m from its write in crossing m + 3. Crossings up to
  // flag_floor were set by reset or by a latency change.
  function automatic bit crossing_flag(longint m);
    if (m <= flag_floor) return 1'b1;
    if (!lost_driven.exists(m)) begin
      `TM_CHECK(0, $sformatf("flag of crossing %0d read before its write", m))
      return 1'b1;
    end
    return lost_driven[m];
  endfunction

  function automatic bit issue_flag(longint n, bit association);
    if (n < 0) before_reset_events++;
    if (floor_by_set && n == flag_floor && lost_driven.exists(n) && !lost_driven[n]) begin
      set_edge_flagged++;
    end
    if (floor_by_set && n == flag_floor + 1) set_edge_own++;
    if (same_write_crossing >= 0 && n >= same_write_crossing - 4 && n <= same_write_crossing) begin
      same_write_events++;
    end
    return crossing_flag(n) || (association && crossing_flag(n + 1));
  endfunction

  // The issue reads the ring as it stands before the edge, so the set and the
  // write of this edge come after it.
  task automatic lost_step(tm_inputs_t in, longint crossing_now, int phase_now);
    case (model.issued)
      ISSUE_PUSH: lost_expected.push_back(issue_flag(model.issued_crossing, in.tw_enable));
      ISSUE_EXTEND: begin
        bit flag = issue_flag(model.issued_crossing, in.tw_enable);
        lost_expected[$] = lost_expected[$] || flag;
      end
      default: ;
    endcase
    if (set_pending) begin
      flag_floor   = crossing_now - LOSS_CROSSINGS - 1;
      floor_by_set = 1'b1;
    end
    set_pending  = (latency_seen >= 0 && in.latency != latency_seen);
    latency_seen = in.latency;
    if (phase_now == PHASES - 1) lost_driven[crossing_now-LOSS_CROSSINGS] = in.lost;
  endtask

  // STIMULUS AND MODEL STEP
  task automatic drive_and_step();
    tm_inputs_t in;
    bit         pop;
    tm_entry_t  popped;
    frame_cmd_t frame;
    longint     crossing_now = model.crossing;
    int         phase_now = model.phase;

    in = '{default: 0};
    in.latency = int'(latency);

    // one frame decision every four crossings, in the pulse phase
    if (model.phase == PULSE_PHASE && (model.crossing % 4) == frame_offset && frames.size() > 0)
    begin
      frame = frames.pop_front();
      in.trigger = (frame.kind == FRAME_TRIGGER);
      in.pattern = frame.pattern;
      in.trigger_tag = frame.trigger_tag;
      in.ecr = (frame.kind == FRAME_ECR);
      in.bcr = (frame.kind == FRAME_BCR);
      if (in.ecr && !ecr_last) ecr_groups++;
      if (in.ecr || in.trigger) ecr_last = in.ecr;
    end

    in.ready = ($urandom_range(99) < ready_percent);
    in.recover = model.can_recover() && ($urandom_range(999) < recover_permille);
    in.lost = ($urandom_range(99) < lost_percent);
    in.tw_enable = (tw_mode == 2) ? 1'($urandom_range(1)) : 1'(tw_mode);

    if (!release_hold && releases.size() > 0 && releases[0].due <= cycle) begin
      release_t head = releases.pop_front();
      in.release_valid = 1'b1;
      in.release_tag = head.tag;
      in_flight[head.tag] = 1'b0;
    end

    trigger_valid   = in.trigger;
    trigger_pattern = in.pattern;
    trigger_tag     = in.trigger_tag;
    ecr             = in.ecr;
    bcr             = in.bcr;
    desc_ready      = in.ready;
    release_valid   = in.release_valid;
    release_tag     = TAG_W'(in.release_tag);
    recover         = in.recover;
    lost            = in.lost;
    tw_enable       = in.tw_enable;

    model.step(in, pop, popped);
    lost_step(in, crossing_now, phase_now);

    if (pop) begin
      `TM_CHECK(desc_valid && desc == popped.desc && desc_coalesced == popped.coalesced, $sformatf(
                "descriptor %p coalesced %0b, expected %p coalesced %0b",
                desc,
                desc_coalesced,
                popped.desc,
                popped.coalesced
                ));
      check_expanded(popped.desc);
      if (lost_expected.size() > 0) begin
        bit flag = lost_expected.pop_front();
        `TM_CHECK(desc.lost == flag, $sformatf(
                                         "lost flag %0b of L1ID %0d, expected %0b by crossing",
                                         desc.lost, desc.l1id, flag))
      end else begin
        `TM_CHECK(0, "descriptor without a flag expected by crossing")
      end
      if (!popped.desc.empty) begin
        longint due = cycle + $urandom_range(release_max, release_min);
        if (releases.size() > 0 && releases[$].due > due) due = releases[$].due;
        releases.push_back('{due: due + 1, tag: int'(popped.desc.tag)});
      end
    end
  endtask

  task automatic clear_inputs();
    trigger_valid = 1'b0;
    ecr           = 1'b0;
    bcr           = 1'b0;
    desc_ready    = 1'b0;
    release_valid = 1'b0;
    recover       = 1'b0;
    lost          = 1'b0;
  endtask

  // A reset clears the model, the pending releases and the builder side.
  task automatic enter_reset();
    model.reset();
    releases.delete();
    frames.delete();
    foreach (in_flight[tag]) in_flight[tag] = 1'b0;
    expire_seen = 1'b0;
    l1id_started = 1'b0;
    ecr_groups = 0;
    restarts_seen = 0;
    ecr_last = 1'b0;
    lost_driven.delete();
    flag_floor   = -1;
    floor_by_set = 1'b0;
    latency_seen = -1;
    set_pending  = 1'b0;
    lost_expected.delete();
    same_write_crossing = -1;
  endtask

  always @(negedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CLOCKS) $fatal(1, "watchdog: %0d clocks", cycle);
    if (in_reset) begin
      check_reset_outputs();
    end else begin
      check_outputs();
    end
    seu_expected = 1'b0;

    if (reset_request > 0) begin
      clear_inputs();
      if (!in_reset) begin
        // assert asynchronously, part of the way into the clock
        in_reset = 1'b1;
        enter_reset();
        fork
          begin
            #(reset_delay);
            rst_n = 1'b0;
          end
        join_none
      end else begin
        reset_request--;
        if (reset_request == 0) begin
          rst_n    = 1'b1;
          in_reset = 1'b0;
          drive_and_step();
        end
      end
    end else if (!in_reset) begin
      drive_and_step();
    end
  end

  // SCENARIO HELPERS
  task automatic wait_clocks(int clocks);
    repeat (clocks) @(negedge clk);
  endtask

  task automatic wait_crossings(int count);
    wait_clocks(count * PHASES);
  endtask

  task automatic wait_frames_sent();
    while (frames.size() > 0) @(negedge clk);
    wait_crossings(5);
  endtask

  task automatic apply_reset(int clocks);
    reset_delay = $urandom_range(9, 1);
    @(negedge clk);
    reset_request = clocks;
    wait (reset_request == 0);
    @(negedge clk);
  endtask

  task automatic send(frame_kind_e kind, bit [PATTERN_W-1:0] pattern = 4'hF);
    frames.push_back('{kind: kind, pattern: pattern, trigger_tag: TRIG_TAG_W'($urandom)});
  endtask

  function automatic bit [PATTERN_W-1:0] random_pattern();
    return PATTERN_W'($urandom_range(15, 1));
  endfunction

  // trigger, ECR, BCR and idle frames in the given percentages
  task automatic send_random(int count, int trigger_percent, int ecr_percent, int bcr_percent);
    repeat (count) begin
      int draw = $urandom_range(99);
      if (draw < trigger_percent) send(FRAME_TRIGGER, random_pattern());
      else if (draw < trigger_percent + ecr_percent) send(FRAME_ECR);
      else if (draw < trigger_percent + ecr_percent + bcr_percent) send(FRAME_BCR);
      else send(FRAME_IDLE);
    end
  endtask

  task automatic drain();
    int saved = ready_percent;
    release_hold  = 1'b0;
    ready_percent = 100;
    wait_frames_sent();
    while (model.queue.size() > 0 || releases.size() > 0) @(negedge clk);
    wait_crossings(2);
    ready_percent = saved;
  endtask

  function automatic int random_latency();
    return $urandom_range(MAX_LATENCY, MIN_LATENCY);
  endfunction

  task automatic start(string name, int latency_value);
    $display("scenario %s: NUM_TAGS %0d, latency %0d", name, NUM_TAGS, latency_value);
    latency = LATENCY_W'(latency_value);
    ready_percent = 100;
    release_hold = 1'b0;
    release_min = 8;
    release_max = 64;
    recover_permille = 0;
    lost_percent = 25;
    tw_mode = 2;
    frame_offset = $urandom_range(3);
    apply_reset(4);
    model.clear_coverage();
    before_reset_events = 0;
    set_edge_flagged = 0;
    set_edge_own = 0;
    same_write_events = 0;
  endtask

  task automatic finish(string name);
    $display(
        "  %s: %0d tagged, %0d empty, %0d runs opened, %0d extended, %0d dropped, %0d deferred",
        name, model.tagged_events, model.empty_events, model.runs_opened, model.runs_extended,
        model.dropped, model.closures_deferred);
    if (model.flushes > 0) begin
      $display("  %s: %0d flushes, %0d held issues, %0d held releases, %0d taken after a window",
               name, model.flushes, model.held_issues, model.released_held,
               model.taken_after_window);
    end
    $display("  %s: %0d flagged, %0d clear, %0d by bit n+1, %0d runs raised, %0d ring sets", name,
             model.lost_events, model.clear_events, model.lost_by_next, model.runs_raised,
             model.ring_sets);
  endtask

  task automatic require(bit condition, string what);
    `TM_CHECK(condition, {"scenario did not reach: ", what})
  endtask

  // SCENARIOS
  task automatic scenario_tags();
    int tagged_before;
    start("tag exhaustion and return", random_latency());
    release_hold = 1'b1;
    repeat ((NUM_TAGS + 16) / 4) send(FRAME_TRIGGER, 4'hF);
    send_random(8, 80, 0, 0);
    wait_frames_sent();
    require(model.empty_events > 0, "empty events with every tag in flight");
    tagged_before = model.tagged_events;
    release_hold  = 1'b0;
    release_min   = 1;
    release_max   = 3;
    wait_crossings(NUM_TAGS);
    send_random(3 * NUM_TAGS, 70, 0, 0);
    wait_frames_sent();
    require(model.tagged_events > tagged_before, "tags used again after their return");
    drain();
  endtask

  task automatic scenario_ecr_tags();
    int applied;
    start("ECR with every tag in flight", random_latency());
    release_hold = 1'b1;
    repeat (NUM_TAGS / 4 + 2) send(FRAME_TRIGGER, 4'hF);
    wait_frames_sent();
    require(model.free_tags() == 0, "every tag in flight");
    applied = model.ecr_applied;
    send(FRAME_ECR);
    send(FRAME_TRIGGER, 4'hF);
    send(FRAME_TRIGGER, 4'b1010);
    send(FRAME_ECR);
    send(FRAME_ECR);
    send(FRAME_TRIGGER, 4'b0001);
    wait_frames_sent();
    require(model.ecr_applied == applied + 3, "ECRs applied while tags are held");
    release_hold = 1'b0;
    send_random(4 * NUM_TAGS, 60, 10, 5);
    drain();
  endtask

  task automatic scenario_fifo();
    start("ECR and BCR with the event-order FIFO full", random_latency());
    ready_percent = 0;
    repeat ((EVENT_FIFO_DEPTH - RUN_RESERVE) / 4) send(FRAME_TRIGGER, 4'hF);
    // runs: each closure opens a new run until the FIFO is full
    for (int run = 0; run < RUN_RESERVE + 3; run++) begin
      send(FRAME_TRIGGER, random_pattern());
      send(FRAME_TRIGGER, 4'hF);
      send(run % 2 ? FRAME_BCR : FRAME_ECR);
    end
    send(FRAME_TRIGGER, 4'hF);
    wait_frames_sent();
    require(model.queue.size() == EVENT_FIFO_DEPTH, "FIFO full");
    require(model.closures_deferred > 0, "closure deferred with the FIFO full");
    require(model.runs_opened == RUN_RESERVE, "one run per reserved entry");
    require(model.max_run > 1, "run with more than one event");
    // a trickle of pops lets the held closures through while triggers go on
    ready_percent = 2;
    send_random(200, 60, 10, 10);
    wait_frames_sent();
    ready_percent = 0;
    send_random(40, 90, 5, 5);
    wait_frames_sent();
    drain();
    send_random(40, 70, 10, 10);
    drain();
  endtask

  task automatic scenario_run_cap();
    start("run count at its limit with the FIFO full", MIN_LATENCY);
    ready_percent = 0;
    repeat ((EVENT_FIFO_DEPTH - RUN_RESERVE) / 4) send(FRAME_TRIGGER, 4'hF);
    repeat (RUN_RESERVE - 1) begin
      send(FRAME_TRIGGER, 4'b1000);
      send(FRAME_ECR);
    end
    repeat (RUN_MAX / 4 + 4) send(FRAME_TRIGGER, 4'hF);
    send(FRAME_ECR);
    send(FRAME_TRIGGER, 4'hF);
    wait_frames_sent();
    require(model.max_run == RUN_MAX, "run at its largest count");
    require(model.dropped > 0, "crossing dropped with no entry and a full run");
    drain();
    send_random(40, 70, 10, 10);
    drain();
  endtask

  task automatic scenario_latency();
    start("latency changes under traffic", random_latency());
    ready_percent = 70;
    release_min   = 16;
    release_max   = 400;
    for (int change = 0; change < 24; change++) begin
      int next;
      case (change % 4)
        0: next = MIN_LATENCY;
        1: next = MAX_LATENCY;
        default: next = random_latency();
      endcase
      send_random($urandom_range(150, 20), 60, 3, 3);
      wait_clocks($urandom_range(1200, 1));
      latency = LATENCY_W'(next);
    end
    wait_frames_sent();
    wait_crossings(MAX_LATENCY);
    require(model.sweep_clocks > 0, "expiry sweep after a lower latency");
    require(model.pause_clocks > 0, "expiry pause after a higher latency");
    drain();
  endtask

  task automatic scenario_wrap();
    start("stamp and BCID wrap at the largest latency", MAX_LATENCY);
    ready_percent = 80;
    // right after a BCR the header BCIDs lie below zero
    send(FRAME_BCR);
    send_random(60, 80, 0, 0);
    wait_frames_sent();
    // run the BCID counter round to its wrap with sparse triggers
    while (model.bcid < 16'hFFFF - 16'(4 * 40)) begin
      if (frames.size() == 0) begin
        send(FRAME_TRIGGER, random_pattern());
        repeat (60) send(FRAME_IDLE);
      end
      @(negedge clk);
    end
    frames.delete();
    send_random(100, 90, 0, 0);
    wait_frames_sent();
    require(model.crossing > 60000 && model.bcid < 16'd1000, "BCID counter wrapped");
    drain();
  endtask

  task automatic scenario_sustained();
    int tagged_before;
    start("a trigger on every crossing", random_latency());
    release_min   = 1;
    release_max   = 4 * NUM_TAGS;
    tagged_before = model.tagged_events;
    repeat (1500) send(FRAME_TRIGGER, 4'hF);
    wait_frames_sent();
    require(model.tagged_events - tagged_before > 1000, "sustained tagged triggers");
    require(model.take_with_release > 0, "tag taken on the edge that returns another");
    drain();
  endtask

  task automatic scenario_seu();
    start("one upset per copy of every triplicated register", random_latency());
    ready_percent = 60;
    release_max = 200;
    recover_permille = 30;
    send_random(400, 60, 5, 5);
    for (int target = 0; target < UPSET_TARGETS; target++) begin
      for (int copy = 0; copy < 3; copy++) begin
        int unsigned index = $urandom_range(1023);
        wait_clocks($urandom_range(40, 3));
        @(negedge clk);
        #2;
        case (target)
          0: `TM_UPSET(dut.u_phase_reg, copy, index)
          1: `TM_UPSET(dut.u_crossing_reg, copy, index)
          2: `TM_UPSET(dut.u_frame_reg, copy, index)
          3: `TM_UPSET(dut.u_command_reg, copy, index)
          4: `TM_UPSET(dut.u_l1id_reg, copy, index)
          5: `TM_UPSET(dut.u_run_reg, copy, index)
          6: `TM_UPSET(dut.u_applied_reg, copy, index)
          7: `TM_UPSET(dut.u_out_reg, copy, index)
          8: `TM_UPSET(dut.u_tag_pool.u_free_reg, copy, index)
          9: `TM_UPSET(dut.u_tag_pool.u_candidate_reg, copy, index)
          10: `TM_UPSET(dut.u_recovery_reg, copy, index)
          11: `TM_UPSET(dut.u_event_fifo.u_pointer_reg, copy, index)
          default: `TM_UPSET(dut.u_loss_reg, copy, index)
        endcase
        seu_expected = 1'b1;
        upset_target = target;
        upsets++;
      end
    end
    wait_frames_sent();
    require(upsets == 3 * UPSET_TARGETS, "upsets injected");
    drain();
  endtask

  task automatic scenario_reset();
    start("reset in mid-traffic", random_latency());
    for (int round = 0; round < 4; round++) begin
      int frames_before;
      ready_percent = (round == 2) ? 0 : 60;
      release_max   = 300;
      send_random(80 + 20 * round, 70, 5, 5);
      wait_clocks($urandom_range(700, 100) + 8 * round);
      frames_before = model.first_crossing_frames;
      apply_reset($urandom_range(6, 1));
      // the first crossing after reset carries a trigger
      frame_offset  = 0;
      ready_percent = 60;
      send(FRAME_TRIGGER, (round % 2) ? 4'hF : 4'b1000);
      send_random(30, 70, 5, 5);
      wait_frames_sent();
      require(model.first_crossing_frames == frames_before + 1,
              "trigger in the first crossing after reset");
    end
    drain();
  endtask

  // Recoveries under sustained triggers, with tags held by the builder and
  // returned inside the windows, and with the FIFO near its run threshold.
  task automatic scenario_recovery();
    start("watchdog recoveries", random_latency());
    release_min = 1;
    release_max = 3 * NUM_TAGS;
    recover_permille = 25;
    repeat (600) send(FRAME_TRIGGER, random_pattern());
    wait_frames_sent();
    require(model.flushes > 20, "recoveries");
    require(model.held_issues > 20, "crossings issued empty with a tag free");
    require(model.released_held > 20, "tags returned inside a window");
    require(model.taken_after_window > 5, "tags granted in the first slot after A");
    ready_percent = 10;
    recover_permille = 40;
    send_random(200, 90, 3, 3);
    wait_frames_sent();
    drain();
  endtask

  task automatic scenario_random();
    start("random traffic", random_latency());
    recover_permille = 2;
    for (int phase_index = 0; phase_index < 12; phase_index++) begin
      ready_percent = $urandom_range(100, 0);
      release_min   = $urandom_range(40, 1);
      release_max   = release_min + $urandom_range(600);
      send_random($urandom_range(200, 40), $urandom_range(95, 30), 4, 4);
      wait_clocks($urandom_range(2000, 1));
      if ($urandom_range(2) == 0) latency = LATENCY_W'(random_latency());
      wait_frames_sent();
    end
    drain();
  endtask

  // Triggers on every crossing name every crossing in turn, so each latency
  // change is followed by the events of crossings w-4 and w-3.
  task automatic scenario_lost(int latency_value);
    int other = (latency_value == MIN_LATENCY) ? MIN_LATENCY + 40 : latency_value - 40;
    start($sformatf("lost-hit flag at latency %0d", latency_value), latency_value);
    release_min  = 1;
    release_max  = NUM_TAGS;
    lost_percent = 30;
    repeat (2 * STAMPS / 4 + 40) send(FRAME_TRIGGER, 4'hF);
    wait_frames_sent();
    require(model.crossing > 2 * STAMPS, "stamp wrapped twice");
    require(before_reset_events > 0, "events of crossings before reset");

    // association off, then on
    tw_mode = 0;
    repeat (100) send(FRAME_TRIGGER, 4'hF);
    wait_frames_sent();
    tw_mode = 1;
    repeat (100) send(FRAME_TRIGGER, 4'hF);
    wait_frames_sent();
    require(model.next_ignored > 0, "bit n+1 ignored with association off");
    require(model.lost_by_next > 0, "flag from bit n+1 with association on");
    require(model.lost_events > 0 && model.clear_events > 0, "events with and without the flag");

    // latency changes with no loss, so only the set flags an event
    tw_mode = 2;
    lost_percent = 0;
    repeat (8) send(FRAME_TRIGGER, 4'hF);
    for (int change = 0; change < 3; change++) begin
      int sets_before = model.ring_sets;
      int edge_before = set_edge_flagged;
      int own_before = set_edge_own;
      repeat ((MAX_LATENCY + 40) / 4) send(FRAME_TRIGGER, 4'hF);
      wait_clocks($urandom_range(40, 8));
      latency = LATENCY_W'((change % 2 == 0) ? other : latency_value);
      wait_frames_sent();
      require(model.ring_sets == sets_before + 1, "ring set by a latency change");
      require(set_edge_flagged > edge_before, "event of crossing w-4 flagged by the set");
      require(set_edge_own > own_before, "event of crossing w-3 with its own bit");
    end

    // a write of the value already held
    begin
      int sets_before = model.ring_sets;
      repeat ((MAX_LATENCY + 40) / 4) send(FRAME_TRIGGER, 4'hF);
      wait_crossings(20);
      same_write_crossing = model.crossing;
      latency = latency;
      wait_frames_sent();
      require(model.ring_sets == sets_before, "no set by a write of the same value");
      require(same_write_events > 0, "events of the crossings before the write");
    end

    // A run opened without loss picks up the flags written after its first
    // issue, once they reach the slot a latency later.
    ready_percent = 0;
    repeat (EVENT_FIFO_DEPTH / 4 + 4) send(FRAME_TRIGGER, 4'hF);
    wait_frames_sent();
    require(model.runs_opened > 0, "run opened with the FIFO nearly full");
    lost_percent = 50;
    repeat ((MAX_LATENCY + 100) / 4) send(FRAME_TRIGGER, 4'hF);
    wait_frames_sent();
    require(model.runs_raised > 0, "run flag raised by a later event");
    drain();
  endtask

  // MAIN
  initial begin
    bit all;
    all   = !$test$plusargs("run_");
    model = new(NUM_TAGS, MAX_LATENCY);
    $display("trigger manager bench, NUM_TAGS %0d, MAX_LATENCY %0d", NUM_TAGS, MAX_LATENCY);
    apply_reset(3);
    if (all || $test$plusargs("run_tags")) begin
      scenario_tags();
      finish("tags");
    end
    if (all || $test$plusargs("run_ecr")) begin
      scenario_ecr_tags();
      finish("ecr_tags");
    end
    if (all || $test$plusargs("run_fifo")) begin
      scenario_fifo();
      finish("fifo");
    end
    if (all || $test$plusargs("run_cap")) begin
      scenario_run_cap();
      finish("run_cap");
    end
    if (all || $test$plusargs("run_latency")) begin
      scenario_latency();
      finish("latency");
    end
    if (all || $test$plusargs("run_wrap")) begin
      scenario_wrap();
      finish("wrap");
    end
    if (all || $test$plusargs("run_sustained")) begin
      scenario_sustained();
      finish("sustained");
    end
    if (all || $test$plusargs("run_seu")) begin
      scenario_seu();
      finish("seu");
    end
    if (all || $test$plusargs("run_reset")) begin
      scenario_reset();
      finish("reset");
    end
    if (all || $test$plusargs("run_recovery")) begin
      scenario_recovery();
      finish("recovery");
    end
    if (all || $test$plusargs("run_lost")) begin
      scenario_lost(MIN_LATENCY);
      finish("lost at the smallest latency");
      scenario_lost(MAX_LATENCY);
      finish("lost at the largest latency");
    end
    if (all || $test$plusargs("run_random")) begin
      scenario_random();
      finish("random");
    end
    $display("%0d checks, %0d errors, %0d clocks", checks, errors, cycle);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
