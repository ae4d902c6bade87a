// Crossing timing, trigger issue, tags, event order and expiry of the periphery.
`include "omr_assert.svh"

module omr_trigger_manager
  import omr_pkg::*;
#(
    parameter int unsigned NUM_TAGS    = 32,
    parameter int unsigned MAX_LATENCY = 500
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    output logic        [     PHASE_W-1:0] phase_o,
    output logic                           bx_strobe_o,
    output logic                           bx_clk_o,
    input  logic                           trigger_valid_i,
    input  logic        [   PATTERN_W-1:0] trigger_pattern_i,
    input  logic        [  TRIG_TAG_W-1:0] trigger_tag_i,
    input  logic                           ecr_i,
    input  logic                           bcr_i,
    input  logic        [   LATENCY_W-1:0] latency_i,
    input  logic                           lost_i,             // loss bit of crossing x - 3
    input  logic                           tw_enable_i,
    output bcast_t                         bcast_o,
    output logic                           desc_valid_o,
    output event_desc_t                    desc_o,
    output logic                           desc_coalesced_o,
    input  logic                           desc_ready_i,
    input  logic                           release_valid_i,
    input  logic        [       TAG_W-1:0] release_tag_i,
    output logic        [FIFO_COUNT_W-1:0] desc_count_o,
    input  logic                           recover_i,          // recovery starts, at R
    output logic                           flush_ahead_o,      // the clock before A
    output logic                           empty_event_o,
    output logic        [      L1ID_W-1:0] l1id_o,
    output logic        [      BCID_W-1:0] bcid_o,
    output logic                           seu_o
);

  // Command pulses arrive in phase 1 of the third crossing after the frame's
  // last bit. Each crossing has one issue slot, in the clock after the pulse.
  localparam int unsigned PULSE_CROSSINGS = 3;
  localparam logic [PHASE_W-1:0] PULSE_PHASE = PHASE_W'(DECODE_DELAY - 1);
  localparam logic [PHASE_W-1:0] ISSUE_PHASE = PULSE_PHASE + 1'b1;
  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(PHASES - 1);
  localparam int unsigned RUN_RESERVE = 8;  // entries kept for run entries
  localparam int unsigned RUN_THRESHOLD = EVENT_FIFO_DEPTH - RUN_RESERVE;
  localparam logic [PHASE_W-1:0] FLUSH_PHASE = PHASE_W'(5);
  localparam int unsigned STAMPS = 1 << STAMP_W;

  `OMR_ASSERT_INIT(a_num_tags, NUM_TAGS >= 8 && NUM_TAGS <= MAX_TAGS)
  `OMR_ASSERT_INIT(a_max_latency, MAX_LATENCY >= MIN_LATENCY && MAX_LATENCY <= MAX_LATENCY_LIMIT)
  `OMR_ASSERT_INIT(a_window_fits, MAX_LATENCY + EXPIRY_MARGIN < (1 << STAMP_W))

  typedef struct packed {
    logic [STAMP_W-1:0] stamp;
    logic [BCID_W-1:0]  bcid;
  } crossing_t;

  typedef struct packed {
    logic [PATTERN_W-1:0]  pattern;      // positions still to issue, next one in the top bit
    logic [POS_W-1:0]      position;
    logic [TRIG_TAG_W-1:0] trigger_tag;
    logic [STAMP_W-1:0]    stamp;        // triggered crossing of the next position
    logic [BCID_W-1:0]     bcid;
  } frame_t;

  typedef struct packed {
    logic ecr;    // L1ID reset waiting for its slot
    logic close;  // run closure waiting for its slot
  } command_t;

  typedef struct packed {
    logic              open;
    logic [L1ID_W-1:0] count;
  } run_t;

  typedef struct packed {
    logic          bx_clk;
    bcast_timing_t timing;
    logic          empty_event;
  } out_t;

  typedef struct packed {
    logic                 armed;    // ring written from crossing 3 on
    logic                 set;      // latency changed in the clock before
    logic [LATENCY_W-1:0] latency;
  } loss_control_t;

  typedef struct packed {
    logic                     pending;  // flush waits for its launch phase
    logic [BCAST_LATENCY-1:0] travel;   // launched flush on its way to the matrix
  } recovery_t;

  // PHASE COUNTER
  // The counter resets to the last phase and the crossing counters to all
  // ones, so the first clock after reset is phase 0 of crossing 0.
  logic [PHASE_W-1:0] phase_q;
  logic [PHASE_W-1:0] phase_d;
  logic               phase_corrected;
  logic               boundary;
  logic               slot;

  assign boundary = (phase_q == LAST_PHASE);
  assign slot     = (phase_q == ISSUE_PHASE);
  assign phase_d  = phase_q + 1'b1;

  omr_tmr_reg #(
      .WIDTH      (PHASE_W),
      .RESET_VALUE(LAST_PHASE)
  ) u_phase_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (phase_d),
      .q_o        (phase_q),
      .corrected_o(phase_corrected)
  );

  // STAMP AND BCID
  crossing_t crossing_q;
  crossing_t crossing_d;
  logic      crossing_corrected;

  always_comb begin
    crossing_d = crossing_q;
    if (boundary) begin
      crossing_d.stamp = crossing_q.stamp + 1'b1;
      crossing_d.bcid  = crossing_q.bcid + 1'b1;
    end
    if (bcr_i) begin
      crossing_d.bcid = '0;
    end
  end

  omr_tmr_reg #(
      .WIDTH      ($bits(crossing_t)),
      .RESET_VALUE('1)
  ) u_crossing_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (crossing_d),
      .q_o        (crossing_q),
      .corrected_o(crossing_corrected)
  );

  // FRAME IN ISSUE
  frame_t frame_q;
  frame_t frame_d;
  logic   frame_corrected;
  logic   issue;

  assign issue = slot && frame_q.pattern[PATTERN_W-1];

  always_comb begin
    frame_d = frame_q;
    if (trigger_valid_i) begin
      frame_d.pattern     = trigger_pattern_i;
      frame_d.position    = '0;
      frame_d.trigger_tag = trigger_tag_i;
      frame_d.stamp       = crossing_q.stamp - STAMP_W'(PULSE_CROSSINGS) - latency_i;
      frame_d.bcid        = crossing_q.bcid - BCID_W'(PULSE_CROSSINGS) - BCID_W'(latency_i);
    end else if (slot && frame_q.pattern != '0) begin
      frame_d.pattern  = frame_q.pattern << 1;
      frame_d.position = frame_q.position + 1'b1;
      frame_d.stamp    = frame_q.stamp + 1'b1;
      frame_d.bcid     = frame_q.bcid + 1'b1;
    end
  end

  omr_tmr_reg #(
      .WIDTH($bits(frame_t))
  ) u_frame_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (frame_d),
      .q_o        (frame_q),
      .corrected_o(frame_corrected)
  );

  // LOSS RING
  // One bit per stamp, written in phase 7 of crossing x for crossing x - 3.
  // The ring is data and is not triplicated. Reset sets every bit, and the
  // writes start with bit 0 at the end of crossing 3, so the crossings before
  // reset keep their flag.
  loss_control_t               loss_q;
  loss_control_t               loss_d;
  logic                        loss_corrected;
  logic          [ STAMPS-1:0] ring_q;
  logic          [ STAMPS-1:0] ring_d;
  logic          [ STAMPS-1:0] ring_turned;  // bit s holds the bit of stamp s + 1
  logic          [STAMP_W-1:0] write_stamp;
  logic                        ring_write;
  logic          [        1:0] pair_q;  // bits n + 1 and n of the next issue
  logic          [        1:0] pair_d;
  logic                        lost_flag;

  assign write_stamp = crossing_q.stamp - STAMP_W'(LOSS_DELAY);
  assign ring_write  = boundary && (loss_q.armed || write_stamp == '0);

  always_comb begin
    loss_d.armed   = loss_q.armed || ring_write;
    loss_d.set     = (latency_i != loss_q.latency);
    loss_d.latency = latency_i;
  end

  omr_tmr_reg #(
      .WIDTH      ($bits(loss_control_t)),
      .RESET_VALUE({2'b00, LATENCY_W'(MAX_LATENCY)})
  ) u_loss_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (loss_d),
      .q_o        (loss_q),
      .corrected_o(loss_corrected)
  );

  // A latency change sets every bit one clock after it arrives. A write on
  // the same edge keeps its own loss bit, so the set covers crossings up to
  // the one before the bit being written.
  always_comb begin
    ring_d = loss_q.set ? '1 : ring_q;
    if (ring_write) begin
      ring_d[write_stamp] = lost_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_q <= '1;
    end else begin
      ring_q <= ring_d;
    end
  end

  // In the pulse phase frame_d already holds the stamp of the next slot, so
  // both bits are read one clock early to keep the 512:1 mux off the issue
  // path. Writes fall only on crossing boundaries, so only a set can change
  // the bits between the read and the slot.
  assign ring_turned = {ring_q[0], ring_q[STAMPS-1:1]};
  assign pair_d = loss_q.set ? 2'b11 : {ring_turned[frame_d.stamp], ring_q[frame_d.stamp]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q <= 2'b11;
    end else begin
      pair_q <= pair_d;
    end
  end

  assign lost_flag = pair_q[0] || (tw_enable_i && pair_q[1]);

  // TAG POOL
  logic             tag_valid;
  logic [TAG_W-1:0] tag;
  logic             tag_seu;
  logic             take;
  logic             grant_hold;

  omr_tag_pool #(
      .NUM_TAGS(NUM_TAGS)
  ) u_tag_pool (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .take_i         (take),
      .hold_i         (grant_hold),
      .release_valid_i(release_valid_i),
      .release_tag_i  (release_tag_i),
      .free_valid_o   (tag_valid),
      .free_tag_o     (tag),
      .seu_o          (tag_seu)
  );

  // ECR AND BCR
  // Both close the open run at the next issue slot. With every FIFO entry in
  // use there is no room for the run that follows, so the closure, and the
  // L1ID reset of an ECR, wait in command_q until an entry is free.
  command_t                    command_q;
  command_t                    command_d;
  logic                        command_corrected;
  run_t                        run_q;
  run_t                        run_d;
  logic                        run_corrected;
  logic     [FIFO_COUNT_W-1:0] fifo_count;
  logic                        fifo_full;
  logic                        nearly_full;
  logic                        close;
  logic                        run_open;

  assign fifo_full   = (fifo_count == FIFO_COUNT_W'(EVENT_FIFO_DEPTH));
  assign nearly_full = (fifo_count >= FIFO_COUNT_W'(RUN_THRESHOLD));
  assign close       = slot && command_q.close && !(run_q.open && fifo_full);
  assign run_open    = run_q.open && !close;

  always_comb begin
    command_d = close ? '0 : command_q;
    if (ecr_i) begin
      command_d.ecr = 1'b1;
    end
    if (ecr_i || bcr_i) begin
      command_d.close = 1'b1;
    end
  end

  omr_tmr_reg #(
      .WIDTH($bits(command_t))
  ) u_command_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (command_d),
      .q_o        (command_q),
      .corrected_o(command_corrected)
  );

  // ISSUE DECISION
  // Below the threshold every crossing is pushed on its own, tagged when a
  // tag is free. From the threshold on it joins the open run or opens a new
  // one. When the open run is at its largest count and no entry is free for
  // the next, the crossing is dropped without an L1ID. No other case loses a
  // triggered crossing.
  logic                     with_tag;
  logic                     extend;
  logic                     open_new;
  logic                     push;
  logic                     numbered;
  logic        [L1ID_W-1:0] l1id_q;
  logic        [L1ID_W-1:0] l1id_d;
  logic        [L1ID_W-1:0] l1id_base;
  logic                     l1id_corrected;
  event_desc_t              push_desc;

  assign with_tag  = issue && !nearly_full && tag_valid;
  assign extend    = issue && nearly_full && run_open && (run_q.count != '1);
  assign open_new  = issue && nearly_full && !extend && !fifo_full;
  assign push      = (issue && !nearly_full) || open_new;
  assign numbered  = push || extend;
  assign take      = with_tag;

  assign l1id_base = (close && command_q.ecr) ? '0 : l1id_q;
  assign l1id_d    = numbered ? l1id_base + 1'b1 : l1id_base;

  always_comb begin
    push_desc             = '0;
    push_desc.l1id        = l1id_base;
    push_desc.bcid        = frame_q.bcid;
    push_desc.trigger_tag = frame_q.trigger_tag;
    push_desc.position    = frame_q.position;
    push_desc.empty       = !with_tag;
    push_desc.lost        = lost_flag;
    push_desc.tag         = with_tag ? tag : '0;
    push_desc.run_count   = L1ID_W'(1);
  end

  always_comb begin
    run_d = run_q;
    if (close) begin
      run_d.open = 1'b0;
    end
    if (push) begin
      run_d.open  = open_new;
      run_d.count = L1ID_W'(1);
    end else if (extend) begin
      run_d.count = run_q.count + 1'b1;
    end
  end

  omr_tmr_reg #(
      .WIDTH(L1ID_W)
  ) u_l1id_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (l1id_d),
      .q_o        (l1id_q),
      .corrected_o(l1id_corrected)
  );

  omr_tmr_reg #(
      .WIDTH($bits(run_t))
  ) u_run_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (run_d),
      .q_o        (run_q),
      .corrected_o(run_corrected)
  );

  // EVENT-ORDER FIFO
  logic fifo_seu;

  omr_event_fifo #(
      .DEPTH(EVENT_FIFO_DEPTH)
  ) u_event_fifo (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .push_i          (push),
      .push_desc_i     (push_desc),
      .push_coalesced_i(open_new),
      .amend_i         (extend),
      .amend_count_i   (run_d.count),
      .amend_lost_i    (lost_flag),
      .desc_valid_o    (desc_valid_o),
      .desc_o          (desc_o),
      .desc_coalesced_o(desc_coalesced_o),
      .desc_ready_i    (desc_ready_i),
      .count_o         (fifo_count),
      .seu_o           (fifo_seu)
  );

  // EXPIRY
  // The latency applied to expiry walks towards latency_i. Stepping it down
  // on every clock but the crossing boundary, where the window already moves,
  // advances the expiry stamp by exactly one per clock. Stepping it up on
  // the boundary only holds the stamp until the window has caught up.
  logic [LATENCY_W-1:0] applied_q;
  logic [LATENCY_W-1:0] applied_d;
  logic                 applied_corrected;

  always_comb begin
    applied_d = applied_q;
    if (applied_q > latency_i && !boundary) begin
      applied_d = applied_q - 1'b1;
    end else if (applied_q < latency_i && boundary) begin
      applied_d = applied_q + 1'b1;
    end
  end

  omr_tmr_reg #(
      .WIDTH      (LATENCY_W),
      .RESET_VALUE(LATENCY_W'(MAX_LATENCY))
  ) u_applied_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (applied_d),
      .q_o        (applied_q),
      .corrected_o(applied_corrected)
  );

  // WATCHDOG RECOVERY
  // The flush is launched in phase 5, between the trigger slot and the
  // strobe, so at the matrix it never shares a clock with either. No tag is
  // granted from R until the flush has reached the matrix, at A.
  recovery_t recovery_q;
  recovery_t recovery_d;
  logic      recovery_corrected;
  logic      launch_flush;
  logic      flush_in_flight;

  assign launch_flush = (recover_i || recovery_q.pending) && (phase_d == FLUSH_PHASE);
  assign flush_in_flight = recovery_q.pending || bcast_o.flush || (recovery_q.travel != '0);
  assign grant_hold = recover_i || flush_in_flight;

  always_comb begin
    recovery_d.pending = (recover_i || recovery_q.pending) && !launch_flush;
    recovery_d.travel  = {recovery_q.travel[BCAST_LATENCY-2:0], bcast_o.flush};
  end

  omr_tmr_reg #(
      .WIDTH($bits(recovery_t))
  ) u_recovery_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (recovery_d),
      .q_o        (recovery_q),
      .corrected_o(recovery_corrected)
  );

  assign flush_ahead_o = recovery_q.travel[BCAST_LATENCY-2];

  // BROADCAST AND PULSES
  // Everything here is launched one crossing ahead of the regions, so the
  // stamps are those of the crossing after the one in progress.
  out_t out_q;
  out_t out_d;
  logic out_corrected;

  always_comb begin
    out_d                      = '0;
    out_d.bx_clk               = (phase_d < PHASE_W'(PHASES / 2));
    out_d.timing.bx_strobe     = (phase_d == LAST_PHASE);
    out_d.timing.bx_stamp      = out_q.timing.bx_stamp;
    out_d.timing.sample_strobe = (phase_d == SAMPLE_PHASE);
    out_d.timing.expire_valid  = 1'b1;
    out_d.timing.expire_stamp  = crossing_d.stamp + 1'b1 - applied_d - STAMP_W'(EXPIRY_MARGIN);
    out_d.timing.trig_valid    = with_tag;
    out_d.timing.trig_stamp    = with_tag ? frame_q.stamp : '0;
    out_d.timing.trig_tag      = with_tag ? tag : '0;
    out_d.timing.flush         = launch_flush;
    out_d.empty_event          = issue && !with_tag;
    if (out_d.timing.bx_strobe) begin
      out_d.timing.bx_stamp = crossing_d.stamp + 1'b1;
    end
  end

  omr_tmr_reg #(
      .WIDTH($bits(out_t))
  ) u_out_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (out_d),
      .q_o        (out_q),
      .corrected_o(out_corrected)
  );

  assign bcast_o       = bcast_join(out_q.timing, '0);
  assign phase_o       = phase_q;
  assign bx_strobe_o   = out_q.timing.bx_strobe;
  assign bx_clk_o      = out_q.bx_clk;
  assign empty_event_o = out_q.empty_event;
  assign l1id_o        = l1id_q;
  assign desc_count_o  = fifo_count;
  assign bcid_o        = crossing_q.bcid;

  // UPSET MONITOR
  // Registered to keep the compare trees off the counter path. An upset of
  // this flop miscounts one correction and touches nothing else.
  logic seu_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seu_q <= 1'b0;
    end else begin
      seu_q <= phase_corrected || crossing_corrected || frame_corrected || tag_seu
               || command_corrected || l1id_corrected || run_corrected || fifo_seu
               || applied_corrected || out_corrected || recovery_corrected || loss_corrected;
    end
  end

  assign seu_o = seu_q;

  // CHECKS
  logic [STAMP_W-1:0] expire_step;

  assign expire_step = out_d.timing.expire_stamp - out_q.timing.expire_stamp;

  `OMR_ASSERT(a_pulse_phase, trigger_valid_i || ecr_i || bcr_i |-> phase_q == PULSE_PHASE, clk_i,
              rst_ni)
  `OMR_ASSERT(a_frame_spacing, trigger_valid_i |-> frame_q.pattern == '0, clk_i, rst_ni)
  `OMR_ASSERT(a_pattern_set, trigger_valid_i |-> trigger_pattern_i != '0, clk_i, rst_ni)
  `OMR_ASSERT(a_command_alone, ecr_i || bcr_i |-> !trigger_valid_i && frame_q.pattern == '0, clk_i,
              rst_ni)
  `OMR_ASSERT(a_latency_range,
              latency_i >= LATENCY_W'(MIN_LATENCY) && latency_i <= LATENCY_W'(MAX_LATENCY), clk_i,
              rst_ni)
  `OMR_ASSERT(a_full_run_open, fifo_full |-> run_q.open, clk_i, rst_ni)
  `OMR_ASSERT(a_trigger_in_slot, out_q.timing.trig_valid |-> phase_q == ISSUE_PHASE + 1'b1, clk_i,
              rst_ni)
  `OMR_ASSERT(a_expiry_step, out_q.timing.expire_valid |-> expire_step <= STAMP_W'(1), clk_i,
              rst_ni)
  `OMR_ASSERT(a_recover_alone, recover_i |-> !flush_in_flight, clk_i, rst_ni)
  `OMR_ASSERT(a_recover_pulse, recover_i |=> !recover_i, clk_i, rst_ni)
  `OMR_ASSERT(a_flush_pulse, out_q.timing.flush |=> !out_q.timing.flush, clk_i, rst_ni)
  `OMR_ASSERT(a_flush_phase, out_q.timing.flush |-> phase_q == FLUSH_PHASE, clk_i, rst_ni)
  `OMR_ASSERT(a_sample_phase, out_q.timing.sample_strobe == (phase_q == SAMPLE_PHASE), clk_i,
              rst_ni)
  `OMR_ASSERT(a_flush_launched, recover_i |-> ##[1:PHASES] out_q.timing.flush, clk_i, rst_ni)
  `OMR_ASSERT(a_no_grant_held, grant_hold |-> !with_tag && !out_d.timing.trig_valid, clk_i, rst_ni)
  `OMR_ASSERT(a_hold_until_flush, out_q.timing.flush |-> grant_hold [* BCAST_LATENCY + 1], clk_i,
              rst_ni)
  `OMR_ASSERT_KNOWN(a_trigger_known, trigger_valid_i, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_command_known, {ecr_i, bcr_i}, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_latency_known, latency_i, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_recover_known, recover_i, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_lost_known, ring_write ? lost_i : 1'b0, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_tw_enable_known, issue ? tw_enable_i : 1'b0, clk_i, rst_ni)
  `OMR_ASSERT(a_lost_read_ahead,
              slot |-> pair_q == {ring_turned[frame_q.stamp], ring_q[frame_q.stamp]}, clk_i, rst_ni)
  `OMR_COVER(c_run_extended, extend, clk_i, rst_ni)
  `OMR_COVER(c_closure_deferred, slot && command_q.close && !close, clk_i, rst_ni)
  `OMR_COVER(c_four_crossings, trigger_valid_i && trigger_pattern_i == '1, clk_i, rst_ni)
  `OMR_COVER(c_ecr_no_free_tag, ecr_i && !tag_valid, clk_i, rst_ni)
  `OMR_COVER(c_bcid_wrap_max_latency,
             boundary && crossing_q.bcid == '1 && !bcr_i && latency_i == LATENCY_W'(MAX_LATENCY),
             clk_i, rst_ni)
  `OMR_COVER(c_empty_event, out_q.empty_event, clk_i, rst_ni)
  `OMR_COVER(c_issue_held, issue && !nearly_full && grant_hold, clk_i, rst_ni)
  `OMR_COVER(c_lost_issued, issue && lost_flag, clk_i, rst_ni)
  `OMR_COVER(c_lost_run_extended, extend && lost_flag, clk_i, rst_ni)
  `OMR_COVER(c_set_with_write, loss_q.set && ring_write, clk_i, rst_ni)

endmodule
