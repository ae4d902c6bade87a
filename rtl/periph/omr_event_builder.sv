// Event builder that frames the merge-tree stream into events in trigger order.
`include "omr_assert.svh"

module omr_event_builder
  import omr_pkg::*;
#(
    parameter int unsigned NUM_TAGS = 32
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           bx_strobe_i,
    input  logic                           desc_valid_i,
    input  event_desc_t                    desc_i,
    input  logic                           desc_coalesced_i,  // run entry, possibly of one event
    output logic                           desc_ready_o,
    input  logic        [FIFO_COUNT_W-1:0] desc_count_i,      // event-order FIFO fill
    input  logic                           root_valid_i,
    input  tree_beat_t                     root_i,
    output logic                           root_ready_o,
    output logic                           evt_valid_o,
    output evt_beat_t                      evt_o,
    input  logic                           evt_ready_i,
    output logic                           release_valid_o,
    output logic        [       TAG_W-1:0] release_tag_o,
    output logic                           recover_o,         // recovery starts, at R
    input  logic                           flush_i,           // readout flushed, at A
    input  logic        [     COUNT_W-1:0] event_limit_i,
    input  logic        [            15:0] watchdog_limit_i,
    output logic                           truncated_o,
    output logic                           duplicate_o,
    output logic                           watchdog_o,
    output logic                           seu_o
);

  `OMR_ASSERT_INIT(a_num_tags, NUM_TAGS >= 1 && NUM_TAGS <= MAX_TAGS)
  `OMR_ASSERT_INIT(a_count_holds_matrix,
                   MAX_CORE_ROWS * MAX_CORE_COLS * REGIONS_PER_CORE < 2 ** COUNT_W)

  typedef enum logic [1:0] {
    S_IDLE,
    S_HEADER,   // further events of a run
    S_RECORDS,
    S_TRAILER
  } state_e;

  typedef struct packed {
    state_e           state;
    logic             has_tag;
    logic             coalesced;
    logic [TAG_W-1:0] tag;
    logic             dup_pending;  // second duplicate of a beat still to be reported
  } control_t;

  typedef struct packed {
    logic [L1ID_W-1:0] l1id;
    logic [L1ID_W-1:0] remaining;  // events of the run after this one
  } run_t;

  typedef struct packed {
    logic [15:0] crossings;
    logic        stalled;    // output held back in this crossing
    logic        expired;    // count has reached the limit
  } watchdog_t;

  typedef struct packed {
    logic                    start;       // high in R
    logic                    dropping;    // root beats dropped until the flush
    logic [FIFO_COUNT_W-1:0] flush_left;  // descriptors held at R still to close
  } recovery_t;

  typedef struct packed {
    logic [COL_W-1:0]    column;
    logic [ROW_W-1:0]    core_row;
    logic [REGION_W-1:0] region;
  } record_key_t;

  // TRIPLICATED CONTROL STATE
  control_t           control_q;
  control_t           control_d;
  run_t               run_q;
  run_t               run_d;
  evt_trailer_t       trailer_q;
  evt_trailer_t       trailer_d;
  watchdog_t          watchdog_q;
  watchdog_t          watchdog_d;
  recovery_t          recovery_q;
  recovery_t          recovery_d;
  logic         [5:0] corrected;

  omr_tmr_reg #(
      .WIDTH($bits(control_t))
  ) u_control_tmr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (control_d),
      .q_o        (control_q),
      .corrected_o(corrected[0])
  );

  omr_tmr_reg #(
      .WIDTH($bits(run_t))
  ) u_run_tmr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (run_d),
      .q_o        (run_q),
      .corrected_o(corrected[1])
  );

  omr_tmr_reg #(
      .WIDTH($bits(evt_trailer_t))
  ) u_trailer_tmr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (trailer_d),
      .q_o        (trailer_q),
      .corrected_o(corrected[2])
  );

  omr_tmr_reg #(
      .WIDTH($bits(watchdog_t))
  ) u_watchdog_tmr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (watchdog_d),
      .q_o        (watchdog_q),
      .corrected_o(corrected[3])
  );

  omr_tmr_reg #(
      .WIDTH($bits(recovery_t))
  ) u_recovery_tmr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (recovery_d),
      .q_o        (recovery_q),
      .corrected_o(corrected[5])
  );

  assign seu_o = |corrected;

  // DESCRIPTOR DATA
  logic [    BCID_W-1:0] bcid_q;
  logic [TRIG_TAG_W-1:0] trigger_tag_q;
  logic [     POS_W-1:0] position_q;
  logic                  lost_q;
  logic                  take_desc;
  logic                  desc_run;
  logic [    L1ID_W-1:0] desc_remaining;  // events of a run after its first
  logic                  flushing;

  // Only an empty descriptor carries a run. The coalesced input marks a run
  // entry, which can hold a single event.
  assign desc_run = desc_i.empty && (desc_coalesced_i || (desc_i.run_count > L1ID_W'(1)));
  assign desc_remaining = (desc_run && desc_i.run_count > L1ID_W'(1)) ?
      desc_i.run_count - 1'b1 : '0;
  assign flushing = (recovery_q.flush_left != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bcid_q        <= '0;
      trigger_tag_q <= '0;
      position_q    <= '0;
      lost_q        <= 1'b0;
    end else if (take_desc) begin
      bcid_q        <= desc_i.bcid;
      trigger_tag_q <= desc_i.trigger_tag;
      position_q    <= desc_i.position;
      lost_q        <= desc_i.lost;
    end
  end

  // ROOT BEAT DECODE
  // A word with another tag never enters the event. It ends the event, and
  // so does anything behind it in the beat.
  tree_word_t  word0;
  tree_word_t  word1;
  record_key_t key0;
  record_key_t key1;
  record_key_t prev_key_q;
  logic        prev_valid_q;
  logic        foreign0;
  logic        foreign1;
  logic        foreign;
  logic        record0;
  logic        record1;
  logic        token;
  logic        dup0;
  logic        dup1;
  logic        keep0;
  logic        keep1;
  logic        room_one;
  logic        room_two;
  logic        emit0;
  logic        emit1;
  logic        beat_stale;

  assign word0 = root_i.word[0];
  assign word1 = root_i.word[1];
  assign key0 = '{column: word0.column, core_row: word0.core_row, region: word0.region};
  assign key1 = '{column: word1.column, core_row: word1.core_row, region: word1.region};

  assign foreign0 = root_i.valid[0] && (word0.tag != control_q.tag);
  assign foreign1 = root_i.valid[1] && (word1.tag != control_q.tag);
  assign foreign = foreign0 || foreign1;

  assign record0 = root_i.valid[0] && !word0.token && !foreign0;
  assign record1 = root_i.valid[1] && !word1.token && !foreign;
  assign token = !foreign && ((root_i.valid[0] && word0.token) || (root_i.valid[1] && word1.token));

  // DUPLICATES AND SIZE LIMIT
  // Slot 1 holds a record only behind a record in slot 0, so its one compare
  // is against slot 0.
  assign dup0 = record0 && prev_valid_q && (key0 == prev_key_q);
  assign dup1 = record1 && (key1 == key0);
  assign keep0 = record0 && !dup0;
  assign keep1 = record1 && !dup1;

  assign room_one = (event_limit_i == '0) || (trailer_q.count < event_limit_i);
  assign room_two = (event_limit_i == '0)
      || ({1'b0, trailer_q.count} + (COUNT_W + 1)'(1) < {1'b0, event_limit_i});
  assign emit0 = keep0 && room_one;
  assign emit1 = keep1 && (keep0 ? room_two : room_one);

  assign beat_stale = (record0 && word0.stale) || (record1 && word1.stale);

  pix_record_t slot0;
  pix_record_t slot1;

  assign slot0 = '{
          column: word0.column,
          core_row: word0.core_row,
          region: word0.region,
          hit_map: word0.hit_map,
          tot: word0.tot
      };
  assign slot1 = '{
          column: word1.column,
          core_row: word1.core_row,
          region: word1.region,
          hit_map: word1.hit_map,
          tot: word1.tot
      };

  // SEQUENCE
  logic                  push_valid;
  logic                  push_ready;
  evt_beat_t             push_beat;
  logic                  take_root;
  logic                  take_event_root;
  logic                  end_event;  // the open event times out here
  logic                  flush_desc;  // tagged descriptor held at R
  logic      [COUNT_W:0] count_sum;
  logic                  duplicate_d;
  logic                  truncated_d;
  logic                  release_valid_d;

  assign desc_ready_o = (control_q.state == S_IDLE) && push_ready;
  assign take_desc = desc_valid_i && desc_ready_o;
  assign flush_desc = take_desc && flushing && !desc_i.empty;

  // From R to A every root beat is taken and dropped. An event whose
  // watchdog has expired takes no further beat.
  assign root_ready_o = recovery_q.dropping || ((control_q.state == S_RECORDS) && push_ready
      && !control_q.dup_pending && !watchdog_q.expired);
  assign take_root = root_valid_i && root_ready_o;
  assign take_event_root = take_root && !recovery_q.dropping;

  assign count_sum = {1'b0, trailer_q.count} + (COUNT_W + 1)'(emit0) + (COUNT_W + 1)'(emit1);

  always_comb begin
    control_d       = control_q;
    run_d           = run_q;
    trailer_d       = trailer_q;
    push_valid      = 1'b0;
    push_beat       = '0;
    duplicate_d     = 1'b0;
    truncated_d     = 1'b0;
    release_valid_d = 1'b0;
    end_event       = 1'b0;

    unique case (control_q.state)
      S_IDLE: begin
        if (take_desc) begin
          push_valid                   = 1'b1;
          push_beat.kind               = EVT_HEADER;
          push_beat.header.l1id        = desc_i.l1id;
          push_beat.header.bcid        = desc_i.bcid;
          push_beat.header.trigger_tag = desc_i.trigger_tag;
          push_beat.header.position    = desc_i.position;
          push_beat.header.empty       = desc_i.empty;
          push_beat.header.coalesced   = desc_run;
          push_beat.header.lost        = desc_i.lost;
          control_d.state              = (desc_i.empty || flushing) ? S_TRAILER : S_RECORDS;
          control_d.has_tag            = !desc_i.empty;
          control_d.coalesced          = desc_run;
          control_d.tag                = desc_i.tag;
          control_d.dup_pending        = 1'b0;
          run_d.l1id                   = desc_i.l1id;
          run_d.remaining              = desc_remaining;
          trailer_d                    = '0;
          trailer_d.timeout            = flush_desc;
        end
      end

      S_HEADER: begin
        if (push_ready) begin
          push_valid                   = 1'b1;
          push_beat.kind               = EVT_HEADER;
          push_beat.header.l1id        = run_q.l1id;
          push_beat.header.bcid        = bcid_q;
          push_beat.header.trigger_tag = trigger_tag_q;
          push_beat.header.position    = position_q;
          push_beat.header.empty       = 1'b1;
          push_beat.header.coalesced   = control_q.coalesced;
          push_beat.header.lost        = lost_q;
          control_d.state              = S_TRAILER;
        end
      end

      S_RECORDS: begin
        if (control_q.dup_pending) begin
          duplicate_d           = 1'b1;
          control_d.dup_pending = 1'b0;
        end else if (take_event_root) begin
          push_valid     = emit0 || emit1;
          push_beat.kind = EVT_RECORDS;
          if (emit0) begin
            push_beat.valid     = {emit1, 1'b1};
            push_beat.record[0] = slot0;
            push_beat.record[1] = slot1;
          end else begin
            push_beat.valid     = {1'b0, emit1};
            push_beat.record[0] = slot1;
          end

          // A region holds one entry per tag, so no event carries out of the count.
          trailer_d.count = count_sum[COUNT_W-1:0];
          if ((keep0 && !emit0) || (keep1 && !emit1)) begin
            trailer_d.truncated = 1'b1;
          end
          if (dup0 || dup1) begin
            trailer_d.duplicate = 1'b1;
            duplicate_d         = 1'b1;
          end
          control_d.dup_pending = dup0 && dup1;
          if (beat_stale) begin
            trailer_d.stale = 1'b1;
          end
          if (foreign) begin
            trailer_d.tag_error = 1'b1;
            end_event           = 1'b1;
          end else if (token) begin
            control_d.state = S_TRAILER;
          end
        end
        if (watchdog_q.expired) begin
          end_event = 1'b1;
        end
        if (end_event) begin
          control_d.state   = S_TRAILER;
          trailer_d.timeout = 1'b1;
        end
      end

      S_TRAILER: begin
        if (push_ready) begin
          push_valid        = 1'b1;
          push_beat.kind    = EVT_TRAILER;
          push_beat.trailer = trailer_q;
          truncated_d       = trailer_q.truncated;
          release_valid_d   = control_q.has_tag;
          trailer_d         = '0;
          if (run_q.remaining != '0) begin
            control_d.state = S_HEADER;
            run_d.l1id      = run_q.l1id + 1'b1;
            run_d.remaining = run_q.remaining - 1'b1;
          end else begin
            control_d.state = S_IDLE;
          end
        end
      end

      default: begin
        control_d.state = S_IDLE;
      end
    endcase
  end

  // PREVIOUS RECORD
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
      prev_key_q   <= '0;
    end else if (take_desc) begin
      prev_valid_q <= 1'b0;
    end else if (take_event_root && record0) begin
      prev_valid_q <= 1'b1;
      prev_key_q   <= record1 ? key1 : key0;
    end
  end

  // WATCHDOG
  // Crossings with the output held back in any clock do not count. Only
  // tagged events wait on the matrix, so only they can time out. The limit
  // compare is registered, so the event ends one clock after its count
  // reaches the limit.
  logic crossing_counted;

  assign crossing_counted = bx_strobe_i && evt_ready_i && !watchdog_q.stalled;

  always_comb begin
    watchdog_d.stalled = bx_strobe_i ? 1'b0 : (watchdog_q.stalled || !evt_ready_i);
    watchdog_d.crossings = watchdog_q.crossings;
    watchdog_d.expired   = !take_desc && (control_q.state == S_RECORDS)
        && (watchdog_limit_i != '0) && (watchdog_q.crossings >= watchdog_limit_i);
    if (take_desc) begin
      watchdog_d.crossings = '0;
    end else if ((control_q.state == S_RECORDS) && crossing_counted
                 && (watchdog_q.crossings != '1)) begin
      watchdog_d.crossings = watchdog_q.crossings + 1'b1;
    end
  end

  // WATCHDOG RECOVERY
  // The decision is registered before it leaves for the trigger manager, so
  // R is the clock after the event ended. The fill seen in R counts every
  // descriptor pushed up to the last tag the pool granted.
  always_comb begin
    recovery_d.start    = end_event;
    recovery_d.dropping = (end_event || recovery_q.dropping) && !flush_i;
    recovery_d.flush_left = recovery_q.flush_left;
    if (recovery_q.start) begin
      recovery_d.flush_left = desc_count_i;
    end else if (take_desc && flushing) begin
      recovery_d.flush_left = recovery_q.flush_left - 1'b1;
    end
  end

  assign recover_o = recovery_q.start;

  // PULSES AND RELEASE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      duplicate_o <= 1'b0;
      truncated_o <= 1'b0;
      watchdog_o  <= 1'b0;
    end else begin
      duplicate_o <= duplicate_d;
      truncated_o <= truncated_d;
      watchdog_o  <= end_event || flush_desc;
    end
  end

  // A wrong release frees a tag still in flight, so the pulse and its tag
  // are triplicated like the control state.
  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
  } release_t;

  release_t release_d;
  release_t release_q;

  assign release_d = '{valid: release_valid_d, tag: control_q.tag};

  omr_tmr_reg #(
      .WIDTH($bits(release_t))
  ) u_release_tmr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (release_d),
      .q_o        (release_q),
      .corrected_o(corrected[4])
  );

  assign release_valid_o = release_q.valid;
  assign release_tag_o   = release_q.tag;

  // OUTPUT REGISTER
  omr_skid #(
      .T(evt_beat_t)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push_valid),
      .in_ready_o (push_ready),
      .in_data_i  (push_beat),
      .out_valid_o(evt_valid_o),
      .out_ready_i(evt_ready_i),
      .out_data_o (evt_o)
  );

  // ASSERTIONS
  logic desc_waits;
  logic root_waits;
  logic emitted;
  logic records_pushed;

  assign desc_waits = desc_valid_i && !desc_ready_o;
  assign root_waits = root_valid_i && !root_ready_o;
  assign emitted = take_event_root && (emit0 || emit1);
  assign records_pushed = push_valid && (push_beat.kind == EVT_RECORDS);

  `OMR_ASSERT(a_desc_stable, desc_waits |=> desc_valid_i && $stable(desc_i), clk_i, rst_ni)
  `OMR_ASSERT(a_desc_single, !desc_valid_i || desc_i.empty || desc_i.run_count == 1, clk_i, rst_ni)
  `OMR_ASSERT(a_desc_tag, !desc_valid_i || desc_i.empty || 32'(desc_i.tag) < NUM_TAGS, clk_i,
              rst_ni)
  `OMR_ASSERT(a_root_held, root_waits |=> root_valid_i && $stable(root_i.valid), clk_i, rst_ni)
  `OMR_ASSERT(a_root_stable, root_waits |=> $stable(root_i.word[0]), clk_i, rst_ni)
  `OMR_ASSERT(a_root_shape, !root_valid_i || (root_i.valid[0] && !(word0.token && root_i.valid[1])),
              clk_i, rst_ni)
  `OMR_ASSERT(a_push_ready, !push_valid || push_ready, clk_i, rst_ni)
  `OMR_ASSERT(a_records_nonempty, !(evt_valid_o && evt_o.kind == EVT_RECORDS) || evt_o.valid[0],
              clk_i, rst_ni)
  `OMR_ASSERT(a_limit_kept, !emitted || event_limit_i == '0 || count_sum <= {1'b0, event_limit_i},
              clk_i, rst_ni)
  `OMR_ASSERT(a_count_no_carry, !take_event_root || !count_sum[COUNT_W], clk_i, rst_ni)
  `OMR_ASSERT(a_release_tag, !release_valid_o || 32'(release_tag_o) < NUM_TAGS, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_state_known, control_q, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_evt_ready_known, evt_ready_i, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_flush_known, flush_i, clk_i, rst_ni)

  // RECOVERY CHECKS
  // The flush reaches the readout in the first phase 5 after R plus the
  // broadcast latency, so between 9 and 16 clocks after R.
  `OMR_ASSERT(a_recover_pulse, recover_o |=> !recover_o, clk_i, rst_ni)
  `OMR_ASSERT(a_flush_pulse, flush_i |=> !flush_i, clk_i, rst_ni)
  `OMR_ASSERT(a_flush_expected, flush_i |-> recovery_q.dropping && !recover_o, clk_i, rst_ni)
  `OMR_ASSERT(a_flush_arrives, recover_o |-> ##[BCAST_LATENCY+1:BCAST_LATENCY+PHASES] flush_i,
              clk_i, rst_ni)
  `OMR_ASSERT(a_decide_once, end_event |-> !recovery_q.dropping && !flushing, clk_i, rst_ni)
  `OMR_ASSERT(a_count_at_r, recover_o |-> !take_desc && control_q.state == S_TRAILER, clk_i, rst_ni)
  `OMR_ASSERT(a_drop_window, recovery_q.dropping |-> root_ready_o && !records_pushed, clk_i, rst_ni)
  `OMR_ASSERT(a_drop_no_event, recovery_q.dropping |-> control_q.state != S_RECORDS, clk_i, rst_ni)
  `OMR_ASSERT(a_held_no_wait, flushing |-> control_q.state != S_RECORDS, clk_i, rst_ni)
  `OMR_ASSERT(a_held_closes, flush_desc |=> control_q.state == S_TRAILER && trailer_q.timeout,
              clk_i, rst_ni)

  // COVER POINTS
  `OMR_COVER(c_truncated, truncated_o, clk_i, rst_ni)
  `OMR_COVER(c_duplicate, duplicate_o, clk_i, rst_ni)
  `OMR_COVER(c_watchdog, watchdog_o, clk_i, rst_ni)
  `OMR_COVER(c_expired, watchdog_q.expired && control_q.state == S_RECORDS, clk_i, rst_ni)
  `OMR_COVER(c_tag_error, take_event_root && foreign, clk_i, rst_ni)
  `OMR_COVER(c_foreign_second, take_event_root && !foreign0 && foreign1, clk_i, rst_ni)
  `OMR_COVER(c_flush_held_back, recovery_q.dropping && !evt_ready_i, clk_i, rst_ni)
  `OMR_COVER(c_flushed_run, take_desc && flushing && desc_run, clk_i, rst_ni)

endmodule
