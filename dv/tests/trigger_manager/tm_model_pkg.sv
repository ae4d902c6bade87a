// Reference model of the trigger and tag manager, stepped once per clock edge.
package tm_model_pkg;
  import omr_pkg::*;

  localparam int PULSE_PHASE = 1;
  localparam int PULSE_CROSSINGS = 3;  // frame end to command pulse
  localparam int ISSUE_PHASE = 2;
  localparam int RUN_RESERVE = 8;
  localparam int RUN_MAX = (1 << L1ID_W) - 1;
  localparam int STAMPS = 1 << STAMP_W;
  localparam int FLUSH_PHASE = 5;  // launch phase of the recovery flush
  localparam int FLUSH_DEPTH = BCAST_LATENCY;  // signed, since_flush is -1 when idle
  localparam int LOSS_CROSSINGS = LOSS_DELAY;  // signed, crossing is -1 before the first edge

  typedef struct {
    event_desc_t desc;
    bit          coalesced;
  } tm_entry_t;

  typedef struct {
    bit                  trigger;
    bit [PATTERN_W-1:0]  pattern;
    bit [TRIG_TAG_W-1:0] trigger_tag;
    bit                  ecr;
    bit                  bcr;
    int                  latency;
    bit                  ready;
    bit                  release_valid;
    int                  release_tag;
    bit                  recover;        // the builder starts a recovery, this clock is R
    bit                  lost;           // matrix loss bit
    bit                  tw_enable;
  } tm_inputs_t;

  typedef enum int {
    ISSUE_NONE,
    ISSUE_PUSH,
    ISSUE_EXTEND,
    ISSUE_DROP
  } issue_e;

  function automatic int wrap_stamp(longint value);
    longint remainder = value % STAMPS;
    return int'(remainder < 0 ? remainder + STAMPS : remainder);
  endfunction

  class tm_model;
    int num_tags;
    int max_latency;

    // STATE AFTER THE LATEST EDGE
    int phase;
    longint crossing;  // unwrapped, 0 is the first crossing after reset
    bit [BCID_W-1:0] bcid;
    bit [L1ID_W-1:0] l1id;
    longint expire;  // unwrapped expiry stamp launched towards the regions
    bit free[MAX_TAGS];
    bit free_before[MAX_TAGS];  // free set one edge earlier

    // FRAME IN ISSUE
    bit frame_active;
    longint frame_crossing;
    int frame_latency;
    bit [BCID_W-1:0] frame_bcid;
    bit [PATTERN_W-1:0] frame_pattern;
    bit [TRIG_TAG_W-1:0] frame_trigger_tag;

    // EVENT ORDER
    bit ecr_pending;
    bit close_pending;
    bit run_open;
    int run_count;
    tm_entry_t queue[$];

    // WATCHDOG RECOVERY
    // Flush in the first phase 5 after R for one clock (L), at the matrix
    // and the readout BCAST_LATENCY clocks later (A). No tag from R to A.
    bit flush_pending;
    int since_flush;  // clocks since L, kept one crossing past A, else -1

    // LOSS RING
    // Reset sets every bit and the first write, of bit 0, ends crossing 3. A
    // latency change seen in one clock sets every bit on the edge that ends
    // the next, before the write of that edge.
    bit ring[STAMPS];
    int seen_latency;  // -1 until the first clock after reset
    bit set_pending;

    // ISSUE OF THE LATEST EDGE
    issue_e issued;
    longint issued_crossing;

    // PULSES AFTER THE LATEST EDGE
    bit trig_valid;
    int trig_stamp;
    int trig_tag;
    longint trig_crossing;
    bit empty_event;
    bit flush;  // on the spine
    bit flush_ahead;  // the clock before A

    // COVERAGE
    int tagged_events;
    int empty_events;
    int runs_opened;
    int runs_extended;
    int dropped;
    int closures_deferred;
    int ecr_applied;
    int full_slots;
    int sweep_clocks;
    int pause_clocks;
    int max_run;
    int take_with_release;  // a tag taken on the edge that returns another
    int first_crossing_frames;  // trigger pulses in crossing 0
    int flushes;
    int held_issues;  // crossings issued in a window with a tag free
    int released_held;  // tags returned in a window
    int taken_after_window;  // tags granted in the first slot after A
    int lost_events;  // entries pushed with the flag
    int clear_events;  // entries pushed without it
    int lost_by_next;  // flag from bit n + 1 alone
    int next_ignored;  // bit n + 1 set, bit n clear, association off
    int runs_raised;  // run flag raised by a later event of the run
    int ring_sets;

    function new(int num_tags, int max_latency);
      this.num_tags = num_tags;
      this.max_latency = max_latency;
      reset();
    endfunction

    function void reset();
      phase = PHASES - 1;
      crossing = -1;
      bcid = '1;
      l1id = '0;
      expire = -longint'(max_latency) - EXPIRY_MARGIN;
      foreach (free[tag]) begin
        free[tag] = (tag < num_tags);
        free_before[tag] = free[tag];
      end
      frame_active = 0;
      ecr_pending = 0;
      close_pending = 0;
      run_open = 0;
      run_count = 0;
      queue.delete();
      trig_valid = 0;
      empty_event = 0;
      flush_pending = 0;
      since_flush = -1;
      flush = 0;
      flush_ahead = 0;
      foreach (ring[stamp]) ring[stamp] = 1;
      seen_latency = -1;
      set_pending = 0;
      issued = ISSUE_NONE;
    endfunction

    // R is never inside a window, so a clock is held when it is R or lies
    // between R and A.
    function bit window();
      return flush_pending || flush || (since_flush >= 1 && since_flush <= FLUSH_DEPTH);
    endfunction

    function bit can_recover();
      return !window();
    endfunction

    function void clear_coverage();
      tagged_events = 0;
      empty_events = 0;
      runs_opened = 0;
      runs_extended = 0;
      dropped = 0;
      closures_deferred = 0;
      ecr_applied = 0;
      full_slots = 0;
      sweep_clocks = 0;
      pause_clocks = 0;
      max_run = 0;
      take_with_release = 0;
      first_crossing_frames = 0;
      flushes = 0;
      held_issues = 0;
      released_held = 0;
      taken_after_window = 0;
      lost_events = 0;
      clear_events = 0;
      lost_by_next = 0;
      next_ignored = 0;
      runs_raised = 0;
      ring_sets = 0;
    endfunction

    function int free_tags();
      int count = 0;
      foreach (free[tag]) count += int'(free[tag]);
      return count;
    endfunction

    function int lowest_free();
      for (int tag = 0; tag < num_tags; tag++) begin
        if (free_before[tag] && free[tag]) return tag;
      end
      return -1;
    endfunction

    // One clock edge. Returns the popped entry through popped/pop.
    function void step(input tm_inputs_t in, output bit pop, output tm_entry_t popped);
      int count = queue.size();
      bit full = (count == EVENT_FIFO_DEPTH);
      bit nearly_full = (count >= EVENT_FIFO_DEPTH - RUN_RESERVE);
      bit free_next[MAX_TAGS] = free;
      bit hold = in.recover || window();
      bit after_window = (since_flush > FLUSH_DEPTH);
      longint target;

      trig_valid  = 0;
      empty_event = 0;
      issued      = ISSUE_NONE;

      // issue slot
      if (phase == ISSUE_PHASE) begin
        if (close_pending) begin
          if (run_open && full) begin
            closures_deferred++;
          end else begin
            run_open = 0;
            if (ecr_pending) begin
              l1id = '0;
              ecr_applied++;
            end
            ecr_pending   = 0;
            close_pending = 0;
          end
        end
        if (full) full_slots++;
        if (frame_active) begin
          int k = int'(crossing - frame_crossing);
          if (frame_pattern[PATTERN_W-1-k]) begin
            int back = frame_latency + PULSE_CROSSINGS - k;  // pulse crossing to triggered one
            longint n = frame_crossing - back;
            bit [BCID_W-1:0] header_bcid = frame_bcid - BCID_W'(back);
            bit own = ring[wrap_stamp(n)];
            bit next = ring[wrap_stamp(n+1)];
            bit lost = own || (in.tw_enable && next);
            tm_entry_t entry;
            entry.desc = '0;
            entry.desc.l1id = l1id;
            entry.desc.bcid = header_bcid;
            entry.desc.trigger_tag = frame_trigger_tag;
            entry.desc.position = POS_W'(k);
            entry.desc.run_count = 1;
            entry.desc.lost = lost;
            entry.coalesced = 0;
            issued_crossing = n;
            if (!own && next) begin
              if (in.tw_enable) lost_by_next++;
              else next_ignored++;
            end
            if (!nearly_full) begin
              int tag = hold ? -1 : lowest_free();
              if (hold && lowest_free() >= 0) held_issues++;
              run_open = 0;
              if (tag >= 0) begin
                if (after_window) taken_after_window++;
                entry.desc.tag = TAG_W'(tag);
                free_next[tag] = 0;
                trig_valid = 1;
                trig_stamp = wrap_stamp(n);
                trig_tag = tag;
                trig_crossing = n;
                tagged_events++;
              end else begin
                entry.desc.empty = 1;
                empty_event = 1;
                empty_events++;
              end
              queue.push_back(entry);
              issued = ISSUE_PUSH;
              if (lost) lost_events++;
              else clear_events++;
              l1id++;
            end else begin
              empty_event = 1;
              empty_events++;
              if (run_open && run_count != RUN_MAX) begin
                run_count++;
                queue[$].desc.run_count = L1ID_W'(run_count);
                if (lost && !queue[$].desc.lost) runs_raised++;
                queue[$].desc.lost = queue[$].desc.lost || lost;
                issued = ISSUE_EXTEND;
                runs_extended++;
                l1id++;
              end else if (!full) begin
                entry.desc.empty = 1;
                entry.coalesced  = 1;
                queue.push_back(entry);
                issued = ISSUE_PUSH;
                if (lost) lost_events++;
                else clear_events++;
                run_open  = 1;
                run_count = 1;
                runs_opened++;
                l1id++;
              end else begin
                issued = ISSUE_DROP;
                dropped++;
              end
              if (run_count > max_run) max_run = run_count;
            end
          end
          if (k == PATTERN_W - 1) frame_active = 0;
        end
      end

      // descriptor pop, head only, from the entries held before this edge
      pop = in.ready && count > 0;
      if (pop) popped = queue.pop_front();

      // tag return
      if (in.release_valid) begin
        free_next[in.release_tag] = 1;
        if (trig_valid) take_with_release++;
        if (hold) released_held++;
      end
      free_before = free;
      free = free_next;

      // command pulses, sampled in the pulse phase
      if (in.ecr) begin
        ecr_pending   = 1;
        close_pending = 1;
      end
      if (in.bcr) begin
        close_pending = 1;
        bcid = '0;
      end
      if (in.trigger) begin
        if (crossing == 0) first_crossing_frames++;
        frame_active = 1;
        frame_crossing = crossing;
        frame_latency = in.latency;
        frame_bcid = bcid;
        frame_pattern = in.pattern;
        frame_trigger_tag = in.trigger_tag;
      end

      // loss ring
      if (set_pending) begin
        foreach (ring[stamp]) ring[stamp] = 1;
        ring_sets++;
      end
      set_pending  = (seen_latency >= 0 && in.latency != seen_latency);
      seen_latency = in.latency;
      if (phase == PHASES - 1 && crossing >= LOSS_CROSSINGS) begin
        ring[wrap_stamp(crossing-LOSS_CROSSINGS)] = in.lost;
      end

      // crossing boundary
      if (phase == PHASES - 1) begin
        crossing++;
        bcid++;
      end
      phase = (phase + 1) % PHASES;

      // recovery flush, as it stands after this edge
      if (since_flush >= 0) since_flush++;
      if (since_flush > FLUSH_DEPTH + PHASES) since_flush = -1;
      flush = (in.recover || flush_pending) && phase == FLUSH_PHASE;
      flush_pending = (in.recover || flush_pending) && !flush;
      if (flush) begin
        since_flush = 0;
        flushes++;
      end
      flush_ahead = (since_flush == FLUSH_DEPTH - 1);

      // expiry launched towards the regions is that of the next crossing
      target = crossing + 1 - in.latency - EXPIRY_MARGIN;
      if (expire < target) begin
        if (expire + 1 < target) sweep_clocks++;
        expire++;
      end else if (expire > target) begin
        pause_clocks++;
      end
    endfunction

  endclass

endpackage
