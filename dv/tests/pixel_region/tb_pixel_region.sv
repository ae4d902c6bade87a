// Pixel region testbench: directed and random streams checked clock by clock against the model.
module tb_pixel_region;
  import omr_pkg::*;
  import pixel_region_model_pkg::*;

  parameter int unsigned BUFFER_DEPTH = 8;

  localparam int NUM_TAGS = 32;
  localparam int HISTORY = 4096;  // crossings of sample history
  localparam int MAX_ERRORS = 20;
  localparam longint WATCHDOG_CLOCKS = 4_000_000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DUT
  bcast_t                                    bcast;
  logic   [PIXELS_PER_REGION-1:0]            discriminator;
  logic   [PIXELS_PER_REGION-1:0]            enable;
  logic   [PIXELS_PER_REGION-1:0]            sampled;
  logic   [            TAG_W-1:0]            read_tag;
  logic                                      read_active;
  logic                                      read;
  logic                                      entry_tagged;
  logic                                      entry_readable;
  logic   [PIXELS_PER_REGION-1:0]            hit_map;
  logic   [PIXELS_PER_REGION-1:0][TOT_W-1:0] tot;
  logic   [                  2:0]            lost;
  logic                                      loss;
  logic                                      match;
  logic   [            TAG_W-1:0]            match_tag;

  omr_pixel_region #(
      .BUFFER_DEPTH(BUFFER_DEPTH)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .bcast_i        (bcast),
      .discriminator_i(discriminator),
      .enable_i       (enable),
      .sampled_o      (sampled),
      .read_tag_i     (read_tag),
      .read_active_i  (read_active),
      .tagged_o       (entry_tagged),
      .readable_o     (entry_readable),
      .hit_map_o      (hit_map),
      .tot_o          (tot),
      .read_i         (read),
      .lost_o         (lost),
      .loss_o         (loss),
      .match_o        (match),
      .match_tag_o    (match_tag)
  );

  // INPUTS OF THE NEXT CLOCK
  bcast_t                         bcast_next;
  logic   [PIXELS_PER_REGION-1:0] discriminator_next;
  logic   [PIXELS_PER_REGION-1:0] enable_next;
  logic   [            TAG_W-1:0] read_tag_next;
  logic                           read_active_next;
  logic                           read_next;

  // PORTS SAMPLED IN THE MIDDLE OF EACH CLOCK
  typedef struct {
    bcast_t                                  bcast;
    logic [PIXELS_PER_REGION-1:0]            discriminator;
    logic [PIXELS_PER_REGION-1:0]            enable;
    logic [PIXELS_PER_REGION-1:0]            sampled;
    logic [TAG_W-1:0]                        read_tag;
    logic                                    read_active;
    logic                                    read;
    logic                                    entry_tagged;
    logic                                    entry_readable;
    logic [PIXELS_PER_REGION-1:0]            hit_map;
    logic [PIXELS_PER_REGION-1:0][TOT_W-1:0] tot;
    logic [2:0]                              lost;
    logic                                    loss;
    logic                                    match;
    logic [TAG_W-1:0]                        match_tag;
    int                                      occupancy;
  } port_sample_t;

  port_sample_t       seen;

  // CHECK BOOKKEEPING
  longint             cycle = 0;  // clock now presented to the region
  region_model        model;
  longint             checks = 0;
  longint             errors = 0;
  longint             records_checked = 0;
  longint             stale_records = 0;
  longint             lost_clocks = 0;
  longint             loss_clocks = 0;
  longint             loss_crossings = 0;
  longint             directed_checks = 0;

  // REGION SETTINGS
  int                 latency = 16;
  int                 expire_phase = 0;
  longint             next_expire = 0;
  int                 tot_limit_setting = 0;
  bit                 tw_enable_setting = 1'b1;
  int                 tw_threshold_setting = 3;
  bit           [3:0] enable_setting = 4'hF;

  // PIXEL PULSE PLAN
  // A pulse covers the sampling instants of crossings start to start+length-1
  // and its edges fall in random phases around them. A glitch covers none.
  typedef struct {
    longint start;
    int     length;
    longint rise;    // first clock at one
    longint fall;    // first clock at zero again
  } pulse_t;

  pulse_t pulses[PIXELS_PER_REGION][$];
  pulse_t glitches[PIXELS_PER_REGION][$];
  bit glitch_level[PIXELS_PER_REGION];
  int glitch_permille = 0;

  // EDGES DRIVEN, BY PHASE
  longint rises_in_phase[PHASES];
  longint falls_in_phase[PHASES];
  longint glitches_driven = 0;

  // SAMPLE HISTORY FOR THE RECORD CHECK
  bit samples_seen[PIXELS_PER_REGION][HISTORY];
  int limit_seen[HISTORY];
  bit tw_enable_seen[HISTORY];
  int threshold_seen[HISTORY];
  bit edge_seen[HISTORY];
  bit [PIXELS_PER_REGION-1:0] level_seen = '0;
  bit [PIXELS_PER_REGION-1:0] discriminator_before = '0;
  bit hit_reported[longint];

  // TRIGGERS, TAGS AND EXPIRY
  typedef struct {
    longint clock;
    longint target;
    int     tag;
  } trigger_request_t;

  typedef struct {
    longint clock;
    int     stamp;
  } expire_request_t;

  typedef struct {
    int     tag;
    longint ready;
  } token_t;

  trigger_request_t       trigger_queue                     [       $];
  expire_request_t        expire_queue                      [       $];
  token_t                 tokens                            [       $];
  longint                 last_trigger_crossing = -1;
  bit                     tag_busy                          [NUM_TAGS];
  longint                 tag_target                        [NUM_TAGS];

  // RANDOM STIMULUS KNOBS
  bit                     random_hits = 1'b0;
  int                     hit_permille = 0;
  int                     walk_percent = 0;
  bit                     random_triggers = 1'b0;
  int                     trigger_permille = 0;
  bit                     early_triggers = 1'b0;
  bit                     stray_expiry = 1'b0;

  // FLUSHES
  longint                 flush_queue                       [       $];
  bit                     flush_with_trigger = 1'b0;
  int                     flush_permille = 0;
  longint                 flush_readers = 0;

  // READER KNOBS AND STATE
  bit                     reader_hold = 1'b0;
  bit               [7:0] read_phases = 8'hFF;
  int                     read_delay_max = 3;
  int                     stale_limit = STALE_WAIT * PHASES;
  int                     hold_per_100k = 0;
  bit                     reader_busy = 1'b0;
  int                     read_wait = 0;
  int                     read_delay = 0;
  int                     random_hold = 0;

  // RECORDS BY TRIGGERED CROSSING
  bit                     record_seen                       [longint];
  bit               [3:0] record_hits                       [longint];
  int                     record_tot                        [longint]  [PIXELS_PER_REGION];
  longint                 directed_probe_clock = -1;
  bit                     sweep_watch = 1'b0;
  bit               [7:0] sweep_phases = '0;

  // TESTBENCH ROUTINES
  class bench;

    function void fail(string message);
      errors++;
      $display("FAIL clock %0d: %s", cycle, message);
      if (errors >= MAX_ERRORS) $fatal(1, "too many failures");
    endfunction

    function void expect_equal(longint observed, longint expected, string what);
      checks++;
      if (observed != expected) begin
        errors++;
        $display("FAIL clock %0d: %s is %0d, expected %0d", cycle, what, observed, expected);
        if (errors >= MAX_ERRORS) $fatal(1, "too many failures");
      end
    endfunction

    // TIME BASE
    function int phase_of(longint clock);
      return int'(clock % PHASES);
    endfunction

    function longint crossing_of(longint clock);
      return clock / PHASES;
    endfunction

    function longint clock_at(longint crossing, int phase);
      return crossing * PHASES + phase;
    endfunction

    function longint planned_end(int pixel);
      if (pulses[pixel].size() == 0) return -2;
      return pulses[pixel][$].start + pulses[pixel][$].length;
    endfunction

    // A pulse may start once the pixel has had one low sample after its last pulse.
    function bit pixel_free(int pixel, longint start);
      return planned_end(pixel) < start;
    endfunction

    // Crossing n is sampled in its clock of phase SAMPLE_PHASE, so an edge may
    // lead the sampling clock by up to seven clocks.
    function longint sample_clock(longint crossing);
      return clock_at(crossing, int'(SAMPLE_PHASE));
    endfunction

    function void add_edges(int pixel, longint rise, longint fall);
      longint start = crossing_of(rise - 1 - int'(SAMPLE_PHASE)) + 1;
      longint stop = crossing_of(fall - 1 - int'(SAMPLE_PHASE)) + 1;
      pulse_t pulse;
      if (rise <= cycle + 1 || fall <= rise) begin
        $fatal(1, "pulse on pixel %0d from clock %0d to %0d cannot be driven", pixel, rise, fall);
      end
      if (stop == start) begin
        pulse = '{start: start, length: 0, rise: rise, fall: fall};
        glitches[pixel].push_back(pulse);
        return;
      end
      if (!pixel_free(pixel, start)) begin
        $fatal(1, "pulse plan overlap on pixel %0d at crossing %0d", pixel, start);
      end
      pulse = '{start: start, length: int'(stop - start), rise: rise, fall: fall};
      pulses[pixel].push_back(pulse);
    endfunction

    function void add_pulse(int pixel, longint start, int length);
      longint rise = sample_clock(start) - $urandom_range(PHASES - 1);
      longint fall = sample_clock(start + length) - $urandom_range(PHASES - 1);
      add_edges(pixel, rise, fall);
    endfunction

    function bit planned_level(int pixel, longint clock);
      bit level = 1'b0;
      while (pulses[pixel].size() > 0 && pulses[pixel][0].fall <= clock) begin
        void'(pulses[pixel].pop_front());
      end
      while (glitches[pixel].size() > 0 && glitches[pixel][0].fall <= clock) begin
        void'(glitches[pixel].pop_front());
      end
      if (pulses[pixel].size() > 0 && pulses[pixel][0].rise <= clock) level = 1'b1;
      if (glitches[pixel].size() > 0 && glitches[pixel][0].rise <= clock) level = 1'b1;
      // random glitches between two sampling clocks, never over one
      if (phase_of(clock) == int'(SAMPLE_PHASE)) begin
        glitch_level[pixel] = 1'b0;
      end else if (glitch_level[pixel]) begin
        glitch_level[pixel] = $urandom_range(1) != 0;
      end else if (glitch_permille > 0 && $urandom_range(999) < glitch_permille) begin
        glitch_level[pixel] = 1'b1;
        glitches_driven++;
      end
      return level | glitch_level[pixel];
    endfunction

    function int take_tag();
      int start = $urandom_range(NUM_TAGS - 1);
      for (int i = 0; i < NUM_TAGS; i++) begin
        int tag = (start + i) % NUM_TAGS;
        if (!tag_busy[tag]) begin
          tag_busy[tag] = 1'b1;
          return tag;
        end
      end
      return -1;
    endfunction

    function void request_trigger(longint clock, longint target);
      int tag = take_tag();
      if (tag < 0) $fatal(1, "no free tag for a directed trigger");
      trigger_queue.push_back('{clock: clock, target: target, tag: tag});
    endfunction

    // PULSE-LEVEL RECORD CHECK
    function bit seen_sample(int pixel, longint crossing);
      if (crossing < 0) return 1'b0;
      return samples_seen[pixel][crossing%HISTORY];
    endfunction

    function bit pulse_fits(int pixel, longint start, int code, bit stale);
      int limit;
      if (start < 0 || !seen_sample(pixel, start) || seen_sample(pixel, start - 1)) return 1'b0;
      limit = limit_seen[start%HISTORY];
      if (code == 0) return stale;
      if (code == TOT_OVERFLOW) begin
        for (int k = 0; k < limit; k++) if (!seen_sample(pixel, start + k)) return 1'b0;
        return 1'b1;
      end
      if (code >= limit) return 1'b0;
      for (int k = 0; k < code; k++) if (!seen_sample(pixel, start + k)) return 1'b0;
      return !seen_sample(pixel, start + code);
    endfunction

    // Every hit must be a pulse that starts in the triggered crossing, or a small one just after it.
    function void check_record(longint target, bit stale);
      for (int p = 0; p < PIXELS_PER_REGION; p++) begin
        longint start;
        bit walked;
        int code = int'(seen.tot[p]);
        if (!seen.hit_map[p]) begin
          expect_equal(code, 0, "code of a pixel without a hit");
          continue;
        end
        checks++;
        walked = tw_enable_seen[(target+1)%HISTORY] && code != 0 &&
            code <= threshold_seen[(target+1)%HISTORY];
        if (pulse_fits(p, target, code, stale)) begin
          start = target;
        end else if (walked && pulse_fits(p, target + 1, code, 1'b0)) begin
          start = target + 1;
        end else begin
          fail($sformatf("pixel %0d code %0d fits no pulse of crossing %0d", p, code, target));
          continue;
        end
        checks++;
        if (hit_reported.exists(start * PIXELS_PER_REGION + p)) begin
          fail($sformatf("pixel %0d pulse of crossing %0d read twice", p, start));
        end
        hit_reported[start*PIXELS_PER_REGION+p] = 1'b1;
      end
    endfunction

    // OUTPUTS AGAINST THE MODEL
    function void check_outputs();
      int index;
      if (seen.read_active) begin
        index = model.find_tagged(int'(seen.read_tag));
        expect_equal(seen.entry_tagged, index >= 0, "tagged_o");
        if (index >= 0) begin
          expect_equal(seen.entry_readable, model.readable(index), "readable_o");
          expect_equal(seen.hit_map, model.entries[index].hit_map, "hit_map_o");
          for (int p = 0; p < PIXELS_PER_REGION; p++) begin
            expect_equal(seen.tot[p], model.entries[index].tot[p], $sformatf("tot_o[%0d]", p));
          end
        end
      end else begin
        expect_equal({seen.entry_tagged, seen.entry_readable}, 0,
                     "tagged_o and readable_o without a token");
      end
      expect_equal(seen.sampled, model.stage_two, "sampled_o");
      expect_equal(seen.lost, model.lost_next, "lost_o");
      if (seen.lost != 0) lost_clocks++;
      expect_equal(seen.loss, model.loss, "loss_o");
      if (seen.loss) loss_clocks++;
      if (model.loss && seen.bcast.bx_strobe) loss_crossings++;
      expect_equal(seen.match, model.match_next, "match_o");
      if (model.match_next) expect_equal(seen.match_tag, model.match_tag_next, "match_tag_o");
      expect_equal(seen.occupancy, model.entries.size(), "occupied entries");

      if (seen.read) begin
        longint target = tag_target[seen.read_tag];
        bit stale = !seen.entry_readable;
        records_checked++;
        if (stale) stale_records++;
        if (seen.entry_tagged) check_record(target, stale);
        record_seen[target] = 1'b1;
        record_hits[target] = seen.hit_map;
        for (int p = 0; p < PIXELS_PER_REGION; p++) record_tot[target][p] = int'(seen.tot[p]);
      end
    endfunction

    function void step_model();
      region_step_t step;
      step.strobe        = seen.bcast.bx_strobe;
      step.stamp         = int'(seen.bcast.bx_stamp);
      step.sample_strobe = seen.bcast.sample_strobe;
      step.expire_valid  = seen.bcast.expire_valid;
      step.expire_stamp  = int'(seen.bcast.expire_stamp);
      step.trig_valid    = seen.bcast.trig_valid;
      step.trig_stamp    = int'(seen.bcast.trig_stamp);
      step.trig_tag      = int'(seen.bcast.trig_tag);
      step.flush         = seen.bcast.flush;
      step.tot_limit     = int'(seen.bcast.tot_limit);
      step.tw_enable     = seen.bcast.tw_enable;
      step.tw_threshold  = int'(seen.bcast.tw_threshold);
      step.discriminator = seen.discriminator;
      step.enable        = seen.enable;
      step.read_active   = seen.read_active;
      step.read_tag      = int'(seen.read_tag);
      step.read          = seen.read;
      model.step(step);
      if (model.error != "") fail(model.error);
      if (model.expired_now && sweep_watch) sweep_phases[phase_of(cycle)] = 1'b1;
      // The record check takes the level of the sampling clock and the enable of the strobe.
      if (phase_of(cycle) == int'(SAMPLE_PHASE)) level_seen = seen.discriminator;
      for (int p = 0; p < PIXELS_PER_REGION; p++) begin
        if (seen.discriminator[p] && !discriminator_before[p]) rises_in_phase[phase_of(cycle)]++;
        if (!seen.discriminator[p] && discriminator_before[p]) falls_in_phase[phase_of(cycle)]++;
      end
      discriminator_before = seen.discriminator;
      if (seen.bcast.bx_strobe) begin
        longint crossing = crossing_of(cycle);
        for (int p = 0; p < PIXELS_PER_REGION; p++) begin
          samples_seen[p][crossing%HISTORY] = level_seen[p] && seen.enable[p];
        end
        limit_seen[crossing%HISTORY] = (seen.bcast.tot_limit == 0) ? TOT_OVERFLOW : int'(seen.bcast.tot_limit);
        tw_enable_seen[crossing%HISTORY] = seen.bcast.tw_enable;
        threshold_seen[crossing%HISTORY] = int'(seen.bcast.tw_threshold);
        edge_seen[crossing%HISTORY] = 1'b0;
        for (int p = 0; p < PIXELS_PER_REGION; p++) begin
          edge_seen[crossing%HISTORY] |= samples_seen[p][crossing%HISTORY] &&
              !samples_seen[p][(crossing+HISTORY-1)%HISTORY];
        end
      end
      if (cycle == directed_probe_clock) begin
        directed_checks++;
        expect_equal({
                     seen.bcast.bx_strobe, seen.bcast.trig_valid, seen.bcast.expire_valid, seen.read
                     }, 4'hF, "strobe, trigger, expiry and read on the meeting clock");
      end
    endfunction

    // RANDOM GENERATORS
    function int random_length();
      int draw = $urandom_range(99);
      if (draw < 50) return $urandom_range(4, 1);
      if (draw < 80) return $urandom_range(12, 5);
      if (draw < 95) return $urandom_range(17, 13);
      return $urandom_range(40, 18);
    endfunction

    function void random_cluster(longint start);
      bit [3:0] chosen = '0;
      if ($urandom_range(999) >= hit_permille) return;
      for (int p = 0; p < PIXELS_PER_REGION; p++) begin
        if (pixel_free(p, start) && $urandom_range(1)) begin
          add_pulse(p, start, random_length());
          chosen[p] = 1'b1;
        end
      end
      if (chosen == '0 || $urandom_range(99) >= walk_percent) return;
      for (int p = 0; p < PIXELS_PER_REGION; p++) begin
        if (!chosen[p] && pixel_free(p, start + 1) && $urandom_range(1)) begin
          add_pulse(p, start + 1, $urandom_range(tw_threshold_setting + 2, 1));
        end
      end
    endfunction

    // Most triggers name a crossing with a leading edge, so that most of them find an entry.
    function void random_trigger(longint crossing);
      longint target;
      int tag;
      if ($urandom_range(999) >= trigger_permille) return;
      for (int attempt = 0; attempt < 8; attempt++) begin
        if (!early_triggers) begin
          target = crossing - latency - $urandom_range(8, 4);
        end else if ($urandom_range(2) != 0) begin
          target = crossing - $urandom_range(12, 1);
        end else begin
          target = crossing - $urandom_range(latency + EXPIRY_MARGIN - 1, 1);
        end
        if (target >= 0 && edge_seen[target%HISTORY]) break;
      end
      if (target < 0) return;
      tag = take_tag();
      if (tag < 0) return;
      trigger_queue.push_back('{clock: clock_at(crossing, $urandom_range(PHASES - 1)),
                              target: target, tag: tag});
    endfunction

    // INPUTS OF THE NEXT CLOCK
    task drive_clock();
      bcast_t next;
      int     phase = phase_of(cycle);
      longint crossing = crossing_of(cycle);
      longint window;

      next = '0;
      next.bx_strobe = (phase == PHASES - 1);
      next.bx_stamp = STAMP_W'(crossing);
      next.sample_strobe = (phase == int'(SAMPLE_PHASE));
      next.tot_limit = TOT_W'(tot_limit_setting);
      next.tw_enable = tw_enable_setting;
      next.tw_threshold = TOT_W'(tw_threshold_setting);

      // expiry sweeps one stamp per clock and pauses while the window catches up
      window = crossing - latency - EXPIRY_MARGIN - ((phase < expire_phase) ? 1 : 0);
      if (stray_expiry && expire_queue.size() == 0 && $urandom_range(99) < 2) begin
        longint stray = crossing - $urandom_range(30);
        expire_queue.push_back('{clock: cycle, stamp: int'(stray % 512)});
      end
      if (expire_queue.size() > 0 && expire_queue[0].clock <= cycle) begin
        next.expire_valid = 1'b1;
        next.expire_stamp = STAMP_W'(expire_queue.pop_front().stamp);
      end else if (next_expire <= window) begin
        next.expire_valid = 1'b1;
        next.expire_stamp = STAMP_W'(next_expire);
        next_expire++;
      end

      if (phase == 0) begin
        if (random_hits) random_cluster(crossing + 2);
        if (random_triggers) random_trigger(crossing);
        enable_next = enable_setting;
      end
      for (int p = 0; p < PIXELS_PER_REGION; p++) begin
        discriminator_next[p] = planned_level(p, cycle);
      end

      if (phase == 0 && flush_permille > 0 && $urandom_range(999) < flush_permille) begin
        flush_queue.push_back(clock_at(crossing, $urandom_range(PHASES - 1)));
      end
      if (flush_queue.size() > 0 && flush_queue[0] <= cycle) begin
        void'(flush_queue.pop_front());
        next.flush = 1'b1;
      end

      // The periphery sends no trigger in the clock of a flush.
      if (trigger_queue.size() > 0 && trigger_queue[0].clock <= cycle &&
          crossing != last_trigger_crossing && (!next.flush || flush_with_trigger)) begin
        trigger_request_t request = trigger_queue.pop_front();
        next.trig_valid = 1'b1;
        next.trig_stamp = STAMP_W'(request.target);
        next.trig_tag = TAG_W'(request.tag);
        last_trigger_crossing = crossing;
        tag_target[request.tag] = request.target;
        tokens.push_back('{tag: request.tag, ready: cycle + TOKEN_DELAY + $urandom_range(4)});
      end

      bcast_next = next;
    endtask

    // CORE-LIKE READER
    task finish_token();
      token_t token = tokens.pop_front();
      tag_busy[token.tag] = 1'b0;
      reader_busy = 1'b0;
      read_next = 1'b0;
      read_active_next = 1'b0;
    endtask

    task run_reader();
      int next_phase = phase_of(cycle + 1);
      // A flush ends the token held and every token not yet taken.
      if (seen.bcast.flush) begin
        if (reader_busy) flush_readers++;
        foreach (tokens[i]) tag_busy[tokens[i].tag] = 1'b0;
        tokens.delete();
        reader_busy = 1'b0;
        read_next = 1'b0;
        read_active_next = 1'b0;
        return;
      end
      if (hold_per_100k > 0 && random_hold == 0 && $urandom_range(99_999) < hold_per_100k) begin
        random_hold = $urandom_range(3000, 100);
      end
      if (random_hold > 0) random_hold--;
      if (reader_busy) begin
        if (seen.read) begin
          finish_token();
        end else if (!seen.entry_tagged) begin
          finish_token();
        end else if (seen.entry_readable || read_wait >= stale_limit) begin
          if (read_delay > 0) begin
            read_delay--;
          end else if (read_phases[next_phase]) begin
            read_next = 1'b1;
          end
        end else begin
          read_wait++;
        end
      end else if (!reader_hold && random_hold == 0 && tokens.size() > 0 &&
                   tokens[0].ready <= cycle && (read_delay_max == 0 || $urandom_range(
              3
          ) > 0)) begin
        reader_busy = 1'b1;
        read_wait = 0;
        read_delay = $urandom_range(read_delay_max);
        read_active_next = 1'b1;
        read_tag_next = TAG_W'(tokens[0].tag);
      end
    endtask

    // SCENARIO HELPERS
    task wait_clock(longint clock);
      while (cycle < clock) @(negedge clk);
    endtask

    task wait_crossing(longint crossing);
      wait_clock(clock_at(crossing, 0));
    endtask

    function longint now_crossing();
      return crossing_of(cycle);
    endfunction

    function bit plans_done();
      for (int p = 0; p < PIXELS_PER_REGION; p++) begin
        if (planned_end(p) >= now_crossing() || glitches[p].size() != 0) return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit quiet();
      longint window = now_crossing() - latency - EXPIRY_MARGIN - 1;
      return plans_done() && trigger_queue.size() == 0 && tokens.size() == 0 &&
          flush_queue.size() == 0 &&
          model.entries.size() == 0 && expire_queue.size() == 0 && next_expire > window;
    endfunction

    // Drain every pulse, trigger and token, then wait until the region is empty.
    task settle();
      longint limit_clock = cycle + 200_000;
      random_hits = 1'b0;
      random_triggers = 1'b0;
      stray_expiry = 1'b0;
      flush_permille = 0;
      hold_per_100k = 0;
      random_hold = 0;
      reader_hold = 1'b0;
      while (!quiet()) begin
        if (cycle > limit_clock) $fatal(1, "region did not settle");
        @(negedge clk);
      end
      wait_clock(cycle + 3 * PHASES);
    endtask

    function void expect_record(longint target, bit [3:0] hits, int codes[4], string what);
      directed_checks++;
      checks++;
      if (!record_seen.exists(target)) begin
        if (hits != 0) fail($sformatf("%s: no record for crossing %0d", what, target));
        return;
      end
      if (hits == 0) begin
        fail($sformatf("%s: unexpected record for crossing %0d", what, target));
        return;
      end
      if (record_hits[target] != hits) begin
        fail($sformatf("%s: hit map %b, expected %b", what, record_hits[target], hits));
      end
      for (int p = 0; p < PIXELS_PER_REGION; p++) begin
        if (hits[p] && record_tot[target][p] != codes[p]) begin
          fail($sformatf(
               "%s: pixel %0d code %0d, expected %0d", what, p, record_tot[target][p], codes[p]));
        end
      end
    endfunction

    // DIRECTED: EDGES IN EVERY PHASE AROUND THE SAMPLING INSTANT
    // A change in phases 0 to SAMPLE_PHASE of crossing n is seen in crossing n,
    // a later one first in crossing n+1. Pixel 1 gets a glitch that covers no
    // sampling instant and must leave no hit.
    task directed_sampling_phases();
      localparam int SPACING = 7;
      longint base;
      longint c;
      settle();
      latency = 16;
      expire_phase = 0;
      tot_limit_setting = 0;
      tw_enable_setting = 1'b0;
      base = now_crossing() + 10;
      c = base;
      for (int rise = 0; rise < PHASES; rise++) begin
        for (int fall = 0; fall < PHASES; fall++) begin
          longint first = (rise <= int'(SAMPLE_PHASE)) ? c : c + 1;
          longint stop = (fall <= int'(SAMPLE_PHASE)) ? c + 3 : c + 4;
          wait_crossing(c - 3);
          add_edges(0, clock_at(c, rise), clock_at(c + 3, fall));
          add_edges(1, clock_at(c, int'(SAMPLE_PHASE) + 1), clock_at(
                    c + 1, (rise + fall) % (int'(SAMPLE_PHASE) + 1)));
          if ((rise + fall) % (int'(SAMPLE_PHASE) + 1) == 0) begin
            add_edges(2, clock_at(c + 1, int'(SAMPLE_PHASE) + 1), clock_at(c + 2, 0));
          end
          request_trigger(clock_at(c + latency + 6, 1), c);
          request_trigger(clock_at(c + latency + 7, 1), c + 1);
          request_trigger(clock_at(c + latency + 8, 1), c + 2);
          c += SPACING;
        end
      end
      settle();
      c = base;
      for (int rise = 0; rise < PHASES; rise++) begin
        for (int fall = 0; fall < PHASES; fall++) begin
          longint first = (rise <= int'(SAMPLE_PHASE)) ? c : c + 1;
          longint stop = (fall <= int'(SAMPLE_PHASE)) ? c + 3 : c + 4;
          int codes[4] = '{int'(stop - first), 0, 0, 0};
          string what = $sformatf("rise in phase %0d, fall in phase %0d", rise, fall);
          for (longint k = c; k <= c + 2; k++) begin
            expect_record(k, (k == first) ? 4'b0001 : 4'b0000, codes, what);
          end
          c += SPACING;
        end
      end
      tw_enable_setting = 1'b1;
    endtask

    // DIRECTED: LEADING EDGE, TOT END, MATCH, EXPIRY AND READ ON ONE CLOCK
    task directed_meeting();
      longint x;
      settle();
      latency = 16;
      expire_phase = PHASES - 1;
      tot_limit_setting = 0;
      tw_enable_setting = 1'b1;
      tw_threshold_setting = 3;
      x = now_crossing() + 40;
      add_pulse(2, x - 27, 2);  // expires on the meeting clock
      add_pulse(0, x - 20, 3);  // read on the meeting clock
      add_pulse(1, x - 10, 2);  // matched on the meeting clock
      add_pulse(3, x - 5, 5);  // ends on the meeting clock
      add_pulse(2, x, 3);  // leading edge on the meeting clock
      request_trigger(clock_at(x - 15, 2), x - 20);
      request_trigger(clock_at(x, PHASES - 1), x - 10);
      request_trigger(clock_at(x + 20, 3), x);
      request_trigger(clock_at(x + 21, 3), x - 5);
      reader_hold = 1'b1;
      read_phases = 8'h80;
      read_delay_max = 0;
      directed_probe_clock = clock_at(x, PHASES - 1);
      wait_crossing(x);
      reader_hold = 1'b0;
      wait_crossing(x + 1);
      read_phases = 8'hFF;
      read_delay_max = 3;
      settle();
      expect_record(x - 20, 4'b0001, '{3, 0, 0, 0}, "meeting read");
      expect_record(x - 10, 4'b0010, '{0, 2, 0, 0}, "meeting match");
      expect_record(x - 5, 4'b1000, '{0, 0, 0, 5}, "meeting ToT end");
      expect_record(x, (BUFFER_DEPTH > 4) ? 4'b0100 : 4'b0000, '{0, 0, 3, 0},
                    "meeting leading edge");
    endtask

    // DIRECTED: A PULSE ENDING IN THE CROSSING ITS ENTRY EXPIRES
    task directed_end_at_expiry();
      longint c;
      for (int round = 0; round < 2; round++) begin
        settle();
        latency = 16;
        expire_phase = (round == 0) ? PHASES - 1 : 0;
        tot_limit_setting = 0;
        c = now_crossing() + 10;
        add_pulse(0, c, 16 + EXPIRY_MARGIN);  // low sample in the expiry crossing
        add_pulse(0, c + 28, 2);
        add_pulse(1, c + 27, 1);
        request_trigger(clock_at(c + 48, 1), c + 28);
        request_trigger(clock_at(c + 49, 1), c + 27);
        settle();
        expect_record(c + 28, 4'b0001, '{2, 0, 0, 0}, "refire after expiry");
        expect_record(c + 27, 4'b0010, '{0, 1, 0, 0}, "hit in the expiry crossing");
      end

      // an expiry forced while the pixel still counts, then the entry is reused
      settle();
      latency = 100;
      c = now_crossing() + 10;
      add_pulse(0, c, 7);
      add_pulse(1, c + 5, 2);
      expire_queue.push_back('{clock: clock_at(c + 4, 3), stamp: int'(c % 512)});
      request_trigger(clock_at(c + 12, 1), c + 5);
      wait_crossing(c + 6);
      directed_checks++;
      checks++;
      if (!dut.occupied[0] || dut.entry_q[0].stamp != STAMP_W'(c + 5)) begin
        fail("reused entry is not in slot 0");
      end
      // the same pixel ends on the strobe that expires its entry
      add_pulse(2, c + 20, 5);
      expire_queue.push_back('{clock: clock_at(c + 25, PHASES - 1), stamp: int'((c + 20) % 512)});
      add_pulse(3, c + 26, 2);
      request_trigger(clock_at(c + 32, 1), c + 26);
      settle();
      expect_record(c + 5, 4'b0010, '{0, 2, 0, 0}, "no write from a pixel of a released entry");
      expect_record(c + 26, 4'b1000, '{0, 0, 0, 2}, "entry after a release on the strobe");
    endtask

    // DIRECTED: TRIGGERS IN FOUR CONSECUTIVE CROSSINGS WITH LONG HITS
    task directed_four_triggers();
      longint n;
      for (int round = 0; round < 2; round++) begin
        settle();
        latency = 16;
        expire_phase = 3;
        tot_limit_setting = 0;
        tw_enable_setting = 1'b1;
        tw_threshold_setting = 3;
        n = now_crossing() + 10;
        add_pulse(0, n, 14);
        add_pulse(1, n + 1, (round == 0) ? 12 : 2);
        add_pulse(2, n + 2, 10);
        add_pulse(3, n + 3, 17);
        for (int k = 0; k < 4; k++) begin
          request_trigger(clock_at(n + latency + 4 + k, 1 + k), n + k);
        end
        settle();
        if (round == 0) begin
          expect_record(n, 4'b0001, '{14, 0, 0, 0}, "four triggers, crossing 0");
          expect_record(n + 1, 4'b0010, '{0, 12, 0, 0}, "four triggers, crossing 1");
        end else begin
          expect_record(n, 4'b0011, '{14, 2, 0, 0}, "four triggers, crossing 0 with walk");
          expect_record(n + 1, 4'b0000, '{0, 0, 0, 0}, "four triggers, crossing 1 moved");
        end
        expect_record(n + 2, 4'b0100, '{0, 0, 10, 0}, "four triggers, crossing 2");
        expect_record(n + 3, 4'b1000, '{0, 0, 0, 15}, "four triggers, crossing 3");
      end
    endtask

    // DIRECTED: FULL BUFFER
    task directed_full_buffer();
      longint c;
      longint first;
      longint lost_before;
      settle();
      latency = 100;
      expire_phase = PHASES - 1;
      tw_enable_setting = 1'b0;
      tot_limit_setting = 0;
      first = now_crossing() + 10;
      c = first;
      lost_before = model.lost_total;
      for (int k = 0; k < BUFFER_DEPTH + 3; k++) begin
        add_pulse(k % PIXELS_PER_REGION, c, 1);
        c += 2;
      end
      add_pulse(0, c, 2);
      add_pulse(1, c, 3);
      add_pulse(3, c, 1);
      wait_crossing(c + 2);
      directed_checks++;
      expect_equal(model.lost_total - lost_before, 6, "hits lost to the full buffer");

      // the oldest entry expires on the strobe clock of a crossing with a leading edge
      add_pulse(2, first + 100 + EXPIRY_MARGIN, 1);
      add_pulse(3, first + 101 + EXPIRY_MARGIN, 2);
      request_trigger(clock_at(first + 100 + EXPIRY_MARGIN, PHASES - 1), first + 2);
      request_trigger(clock_at(first + 121 + EXPIRY_MARGIN, 1), first + 101 + EXPIRY_MARGIN);
      settle();
      directed_checks++;
      expect_equal(model.lost_total - lost_before, 7, "hit lost on the releasing strobe");
      expect_record(first + 2, 4'b0010, '{0, 1, 0, 0}, "full buffer, surviving entry");
      expect_record(first + 101 + EXPIRY_MARGIN, 4'b1000, '{0, 0, 0, 2}, "entry after expiry");
      tw_enable_setting = 1'b1;
    endtask

    // DIRECTED: STALE READ OF A COUNTING ENTRY, THEN REUSE OF ITS SLOT
    task directed_stale_read();
      longint c;
      settle();
      latency = 16;
      tot_limit_setting = 0;
      tw_enable_setting = 1'b1;
      tw_threshold_setting = 3;
      stale_limit = 2 * PHASES;
      c = now_crossing() + 10;
      add_pulse(0, c, 10);
      add_pulse(1, c + 6, 4);
      request_trigger(clock_at(c + 1, 3), c);
      request_trigger(clock_at(c + 6 + latency + 4, 1), c + 6);
      wait_crossing(c + 7);
      directed_checks++;
      checks++;
      if (!dut.occupied[0] || dut.entry_q[0].stamp != STAMP_W'(c + 6)) begin
        fail("entry after the stale read is not in slot 0");
      end
      settle();
      stale_limit = STALE_WAIT * PHASES;
      expect_record(c, 4'b0001, '{0, 0, 0, 0}, "stale read while counting");
      expect_record(c + 6, 4'b0010, '{0, 4, 0, 0}, "slot reused after a stale read");
    endtask

    // DIRECTED: EVERY TOT PAIR AROUND THE ASSOCIATION THRESHOLD
    task directed_tot_pairs();
      localparam int SPACING = 26;
      int settings[4][3] = '{'{1, 3, 0}, '{1, 9, 0}, '{1, 8, 6}, '{0, 3, 0}};
      longint base;
      longint n;
      foreach (settings[s]) begin
        int threshold = settings[s][1];
        int limit = (settings[s][2] == 0) ? TOT_OVERFLOW : settings[s][2];
        settle();
        latency = 16;
        expire_phase = 5;
        tw_enable_setting = settings[s][0];
        tw_threshold_setting = threshold;
        tot_limit_setting = settings[s][2];
        base = now_crossing() + 8;
        n = base;
        for (int ta = 1; ta <= 16; ta++) begin
          for (int tb = 1; tb <= 16; tb++) begin
            wait_crossing(n - 4);
            add_pulse(0, n, ta);
            add_pulse(1, n + 1, tb);
            request_trigger(clock_at(n + latency + 5, 2), n);
            request_trigger(clock_at(n + latency + 6, 2), n + 1);
            n += SPACING;
          end
        end
        settle();
        n = base;
        for (int ta = 1; ta <= 16; ta++) begin
          for (int tb = 1; tb <= 16; tb++) begin
            int code_a = (ta < limit) ? ta : TOT_OVERFLOW;
            int code_b = (tb < limit) ? tb : TOT_OVERFLOW;
            bit moves = settings[s][0] && code_a > threshold && code_b <= threshold;
            string what = $sformatf(
                "pair A=%0d B=%0d threshold %0d limit %0d", ta, tb, threshold, limit
            );
            if (moves) begin
              expect_record(n, 4'b0011, '{code_a, code_b, 0, 0}, what);
              expect_record(n + 1, 4'b0000, '{0, 0, 0, 0}, what);
            end else begin
              expect_record(n, 4'b0001, '{code_a, 0, 0, 0}, what);
              expect_record(n + 1, 4'b0010, '{0, code_b, 0, 0}, what);
            end
            n += SPACING;
          end
        end
      end
      tot_limit_setting = 0;
      tw_enable_setting = 1'b1;
      tw_threshold_setting = 3;
    endtask

    // DIRECTED: ASSOCIATION AGAINST TRIGGERS AND RELEASES ON NEARBY CLOCKS
    task directed_association_guards();
      longint n;

      // an early trigger on either entry stops the move
      for (int early = 0; early < 2; early++) begin
        settle();
        latency = 16;
        expire_phase = 6;
        tot_limit_setting = 0;
        tw_enable_setting = 1'b1;
        tw_threshold_setting = 3;
        n = now_crossing() + 10;
        add_pulse(0, n, 8);
        add_pulse(1, n + 1, 1);
        if (early == 0) begin
          request_trigger(clock_at(n + 2, 3), n);
          request_trigger(clock_at(n + latency + 6, 1), n + 1);
        end else begin
          request_trigger(clock_at(n + 2, 3), n + 1);
          request_trigger(clock_at(n + latency + 6, 1), n);
        end
        settle();
        expect_record(n, 4'b0001, '{8, 0, 0, 0}, "triggered entry takes no hit");
        expect_record(n + 1, 4'b0010, '{0, 1, 0, 0}, "triggered entry gives no hit");
      end

      // an expiry of A on the clock the move is due stops it
      settle();
      n = now_crossing() + 10;
      add_pulse(0, n, 8);
      add_pulse(1, n + 1, 1);
      expire_queue.push_back('{clock: clock_at(n + 4, 0), stamp: int'(n % 512)});
      request_trigger(clock_at(n + latency + 6, 1), n + 1);
      settle();
      expect_record(n + 1, 4'b0010, '{0, 1, 0, 0}, "no move into an expiring entry");

      // a trigger and an expiry of one entry on one clock leave it triggered
      settle();
      expire_phase = 4;
      n = now_crossing() + 10;
      add_pulse(2, n, 2);
      request_trigger(clock_at(n + latency + EXPIRY_MARGIN, 4), n);
      settle();
      expect_record(n, 4'b0100, '{0, 0, 2, 0}, "trigger beats expiry on one clock");

      // the previous entry released before the next strobe leaves the new entry unlinked
      settle();
      n = now_crossing() + 10;
      add_pulse(3, n - 2, 1);
      add_pulse(0, n, 5);
      add_pulse(1, n + 1, 1);
      add_pulse(2, n + 3, 6);
      expire_queue.push_back('{clock: clock_at(n + 1, 1), stamp: int'((n - 2) % 512)});
      expire_queue.push_back('{clock: clock_at(n + 1, 2), stamp: int'(n % 512)});
      request_trigger(clock_at(n + latency + 6, 1), n + 1);
      request_trigger(clock_at(n + latency + 8, 1), n + 3);
      wait_crossing(n + 4);
      directed_checks++;
      checks++;
      if (dut.entry_q[0].stamp != STAMP_W'(n + 1) || dut.entry_q[1].stamp != STAMP_W'(n + 3) ||
          !dut.occupied[0] || !dut.occupied[1]) begin
        fail("early release case did not place B in slot 0 and D in slot 1");
      end
      settle();
      expect_record(n + 1, 4'b0010, '{0, 1, 0, 0}, "no link to an entry released early");
      expect_record(n + 3, 4'b0100, '{0, 0, 6, 0}, "slot of the released entry reused");
    endtask

    // DIRECTED: A REUSED SLOT NEVER RECEIVES A HIT THROUGH A CUT LINK
    task directed_reuse();
      longint b;
      settle();
      latency = 16;
      expire_phase = 2;
      tot_limit_setting = 0;
      tw_enable_setting = 1'b1;
      tw_threshold_setting = 3;
      b = now_crossing() + 10;
      add_pulse(0, b, 6);  // A, slot 0
      add_pulse(1, b + 1, 1);  // B, slot 1, moves into A
      add_pulse(2, b + 2, 3);  // C, slot 2, linked to B
      add_pulse(1, b + 4, 6);  // D takes slot 1
      request_trigger(clock_at(b + latency + 5, 1), b);
      request_trigger(clock_at(b + latency + 6, 1), b + 2);
      request_trigger(clock_at(b + latency + 7, 1), b + 4);
      wait_crossing(b + 5);
      directed_checks++;
      checks++;
      if (dut.entry_q[1].stamp != STAMP_W'(b + 4) || dut.entry_q[2].stamp != STAMP_W'(b + 2) ||
          !dut.occupied[1] || !dut.occupied[2]) begin
        fail("reuse case did not place D in slot 1 beside C in slot 2");
      end
      settle();
      expect_record(b, 4'b0011, '{6, 1, 0, 0}, "reuse case, A with B");
      expect_record(b + 2, 4'b0100, '{0, 0, 3, 0}, "reuse case, C stays");
      expect_record(b + 4, 4'b0010, '{0, 6, 0, 0}, "reuse case, D alone");

      // a hit adopted from the next crossing is never passed on to the crossing before
      b = now_crossing() + 10;
      add_pulse(0, b, 8);
      add_pulse(3, b, 1);
      add_pulse(1, b + 1, 8);
      add_pulse(2, b + 1, 2);
      add_pulse(3, b + 2, 2);
      for (int k = 0; k < 3; k++) request_trigger(clock_at(b + latency + 5 + k, 1), b + k);
      settle();
      expect_record(b, 4'b1101, '{8, 0, 2, 1}, "chain, first crossing");
      expect_record(b + 1, 4'b1010, '{0, 8, 0, 2}, "chain, adopted hit stays");
      expect_record(b + 2, 4'b0000, '{0, 0, 0, 0}, "chain, emptied entry");
    endtask

    // DIRECTED: STAMP REUSE 512 CROSSINGS AFTER A TRIGGERED, UNREAD ENTRY
    task directed_stamp_reuse();
      longint s;
      settle();
      latency = 500;
      expire_phase = 4;
      tot_limit_setting = 0;
      tw_enable_setting = 1'b1;
      tw_threshold_setting = 3;
      s = now_crossing() + 10;
      add_pulse(0, s, 2);
      add_pulse(1, s + 1, 9);
      add_pulse(2, s + 512, 7);
      add_pulse(3, s + 513, 1);
      reader_hold = 1'b1;
      request_trigger(clock_at(s + 505, 2), s);
      request_trigger(clock_at(s + 506, 2), s + 1);
      request_trigger(clock_at(s + 512 + 505, 2), s + 512);
      request_trigger(clock_at(s + 512 + 506, 2), s + 513);
      wait_crossing(s + 512 + 510);
      directed_checks++;
      expect_equal(model.entries.size(), 3, "entries held across the stamp wrap");
      reader_hold = 1'b0;
      settle();
      expect_record(s, 4'b0001, '{2, 0, 0, 0}, "stamp reuse, first pass");
      expect_record(s + 1, 4'b0010, '{0, 9, 0, 0}, "stamp reuse, first pass next crossing");
      expect_record(s + 512, 4'b1100, '{0, 0, 7, 1}, "stamp reuse, second pass");
      expect_record(s + 513, 4'b0000, '{0, 0, 0, 0}, "stamp reuse, moved entry");
      latency = 16;
    endtask

    // DIRECTED: LATENCY REDUCTION SWEEPING ENTRIES AT EVERY PHASE
    task directed_latency_sweep();
      int     per_round = (BUFFER_DEPTH > 8) ? 8 : BUFFER_DEPTH - 1;
      int     wanted;
      longint c;
      longint lower;
      longint start;
      sweep_phases = '0;
      for (int round = 0; round < 4 && sweep_phases != 8'hFF; round++) begin
        settle();
        latency = 200;
        expire_phase = 0;
        tot_limit_setting = 0;
        tw_enable_setting = 1'b0;
        c = now_crossing() + 10;
        // a triggered entry must survive the sweep
        add_pulse(3, c - 5, 2);
        request_trigger(clock_at(c - 2, 1), c - 5);
        for (int k = 0; k < per_round; k++) begin
          add_pulse(k % PIXELS_PER_REGION, c + 9 * k, 1);
        end
        reader_hold = 1'b1;
        lower = c + 9 * per_round + 40;
        wait_crossing(lower);
        // the sweep presents one stamp per clock, so pick the clock that puts stamp c on phase wanted
        wanted = (round * per_round) % PHASES;
        start  = cycle + 1;
        start += ((wanted - int'((start + c - next_expire) % PHASES)) % PHASES + PHASES) % PHASES;
        wait_clock(start - 1);
        sweep_watch = 1'b1;
        latency = 16;
        wait_crossing(lower + 40);
        sweep_watch = 1'b0;
        directed_checks++;
        expect_equal(model.entries.size(), 1, "entries left after the sweep");
        // late triggers for swept crossings must find nothing
        request_trigger(clock_at(lower + 41, 1), c);
        request_trigger(clock_at(lower + 42, 1), c + 18);
        reader_hold = 1'b0;
        settle();
        expect_record(c - 5, 4'b1000, '{0, 0, 0, 2}, "triggered entry kept by the sweep");
        expect_record(c, 4'b0000, '{0, 0, 0, 0}, "swept entry");
        expect_record(c + 18, 4'b0000, '{0, 0, 0, 0}, "swept entry");
      end
      directed_checks++;
      expect_equal(sweep_phases, 8'hFF, "sweep phases that released an entry");
      tw_enable_setting = 1'b1;
    endtask

    // DIRECTED: FLUSH WITH A READ UNDER WAY, THEN THE ENTRIES IT KEPT
    task directed_flush();
      longint n;
      longint readers_before;
      settle();
      latency = 60;
      expire_phase = 3;
      tot_limit_setting = 0;
      tw_enable_setting = 1'b1;
      tw_threshold_setting = 3;
      readers_before = flush_readers;
      n = now_crossing() + 10;
      add_pulse(0, n, 20);  // A, triggered at once, still counting at the flush
      add_pulse(1, n + 1, 1);  // B, small, linked to A
      add_pulse(2, n + 3, 9);  // C, large, not triggered
      add_pulse(3, n + 4, 2);  // D, small, linked to C
      request_trigger(clock_at(n + 2, 3), n);
      flush_queue.push_back(clock_at(n + 5, 4));
      wait_crossing(n + 6);
      directed_checks++;
      expect_equal(flush_readers - readers_before, 1, "flushes that met the reader of A");
      expect_equal(model.entries.size(), 3, "entries kept by the flush");
      request_trigger(clock_at(n + 8, 1), n + 1);
      request_trigger(clock_at(n + 9, 1), n + 3);
      request_trigger(clock_at(n + 10, 1), n + 4);
      request_trigger(clock_at(n + 11, 1), n);
      settle();
      expect_record(n, 4'b0000, '{0, 0, 0, 0}, "flushed entry");
      expect_record(n + 1, 4'b0010, '{0, 1, 0, 0}, "entry linked to a flushed one");
      expect_record(n + 3, 4'b1100, '{0, 0, 9, 2}, "kept entry with its walked hit");
      expect_record(n + 4, 4'b0000, '{0, 0, 0, 0}, "kept entry emptied by the walk");

      // a trigger in the clock of the flush is ignored, and the entry is read later
      latency = 40;
      n = now_crossing() + 10;
      add_pulse(1, n, 3);
      flush_with_trigger = 1'b1;
      request_trigger(clock_at(n + 3, 2), n);
      flush_queue.push_back(clock_at(n + 3, 2));
      wait_crossing(n + 4);
      flush_with_trigger = 1'b0;
      directed_checks++;
      expect_equal(model.entries.size(), 1, "entries after a trigger that met the flush");
      expect_equal(dut.triggered, 0, "triggered entries after a trigger that met the flush");
      request_trigger(clock_at(n + 6, 2), n);
      settle();
      expect_record(n, 4'b0010, '{0, 3, 0, 0}, "entry triggered after the flush");
    endtask

    // RANDOM PHASES
    task random_phase(int index);
      int draw = $urandom_range(99);
      longint stop;
      settle();
      if (draw < 50) latency = $urandom_range(40, MIN_LATENCY);
      else if (draw < 80) latency = $urandom_range(200, 41);
      else latency = $urandom_range(MAX_LATENCY_LIMIT, 201);
      expire_phase = $urandom_range(PHASES - 1);
      tot_limit_setting = $urandom_range(15);
      tw_enable_setting = $urandom_range(3) != 0;
      tw_threshold_setting = ($urandom_range(3) == 0) ? $urandom_range(15) : $urandom_range(6, 1);
      enable_setting = ($urandom_range(3) == 0) ? 4'($urandom_range(15)) : 4'hF;
      hit_permille = ($urandom_range(2) == 0) ? $urandom_range(400, 150) : $urandom_range(120, 10);
      walk_percent = $urandom_range(60, 10);
      trigger_permille = $urandom_range(400, 50);
      early_triggers = $urandom_range(2) == 0;
      stray_expiry = $urandom_range(4) == 0;
      hold_per_100k = $urandom_range(1) ? 20 : 0;
      flush_permille = ($urandom_range(2) != 0) ? $urandom_range(10, 2) : 0;
      stale_limit = (early_triggers && $urandom_range(1)) ? $urandom_range(60, 4) :
          STALE_WAIT * PHASES;
      read_delay_max = $urandom_range(6);
      glitch_permille = $urandom_range(1) ? $urandom_range(40, 5) : 0;
      $display("random phase %0d: latency %0d, ToT limit %0d, walk %0d threshold %0d", index,
               latency, tot_limit_setting, tw_enable_setting, tw_threshold_setting);
      $display("  hits %0d, triggers %0d, early %0d, stray expiry %0d, stale limit %0d, flush %0d",
               hit_permille, trigger_permille, early_triggers, stray_expiry, stale_limit,
               flush_permille);
      random_hits = 1'b1;
      random_triggers = 1'b1;
      stop = now_crossing() + 3000;
      while (now_crossing() < stop) begin
        wait_crossing(now_crossing() + $urandom_range(900, 200));
        if ($urandom_range(2) == 0) begin
          latency = $urandom_range((latency > 100) ? MAX_LATENCY_LIMIT : 120, MIN_LATENCY);
        end
      end
      random_hits = 1'b0;
      glitch_permille = 0;
      wait_crossing(now_crossing() + 50);
      settle();
      enable_setting = 4'hF;
      stale_limit = STALE_WAIT * PHASES;
      read_delay_max = 3;
    endtask

  endclass

  bench env = new;

  // Ports are sampled on the falling edge, away from every update of the region and its inputs.
  always @(negedge clk) begin
    seen.bcast = bcast;
    seen.discriminator = discriminator;
    seen.enable = enable;
    seen.sampled = sampled;
    seen.read_tag = read_tag;
    seen.read_active = read_active;
    seen.read = read;
    seen.entry_tagged = entry_tagged;
    seen.entry_readable = entry_readable;
    seen.hit_map = hit_map;
    seen.tot = tot;
    seen.lost = lost;
    seen.loss = loss;
    seen.match = match;
    seen.match_tag = match_tag;
    seen.occupancy = $countones(dut.occupied);
  end

  // The routines only compute next values, and this block alone writes the region inputs.
  always @(posedge clk) begin
    if (rst_n) begin
      discriminator_next = discriminator;
      enable_next = enable;
      read_tag_next = read_tag;
      read_active_next = read_active;
      read_next = 1'b0;
      env.check_outputs();
      env.step_model();
      env.run_reader();
      cycle++;
      env.drive_clock();
      bcast <= bcast_next;
      discriminator <= discriminator_next;
      enable <= enable_next;
      read_tag <= read_tag_next;
      read_active <= read_active_next;
      read <= read_next;
      if (cycle > WATCHDOG_CLOCKS) $fatal(1, "watchdog: no end after %0d clocks", cycle);
    end
  end

  initial begin
    model = new(BUFFER_DEPTH);
    bcast = '0;
    discriminator = '0;
    enable = '1;
    read_active = 1'b0;
    read_tag = '0;
    read = 1'b0;
    repeat (4) @(negedge clk);
    discriminator_next = '0;
    enable_next = '1;
    env.drive_clock();
    bcast = bcast_next;
    rst_n = 1'b1;

    $display("directed: sampling phases at crossing %0d", env.now_crossing());
    env.directed_sampling_phases();
    $display("directed: meeting at crossing %0d", env.now_crossing());
    env.directed_meeting();
    $display("directed: end at expiry at crossing %0d", env.now_crossing());
    env.directed_end_at_expiry();
    $display("directed: four triggers at crossing %0d", env.now_crossing());
    env.directed_four_triggers();
    $display("directed: full buffer at crossing %0d", env.now_crossing());
    env.directed_full_buffer();
    $display("directed: stale read at crossing %0d", env.now_crossing());
    env.directed_stale_read();
    $display("directed: tot pairs at crossing %0d", env.now_crossing());
    env.directed_tot_pairs();
    $display("directed: reuse at crossing %0d", env.now_crossing());
    env.directed_reuse();
    $display("directed: association guards at crossing %0d", env.now_crossing());
    env.directed_association_guards();
    $display("directed: stamp reuse at crossing %0d", env.now_crossing());
    env.directed_stamp_reuse();
    $display("directed: latency sweep at crossing %0d", env.now_crossing());
    env.directed_latency_sweep();
    $display("directed: flush at crossing %0d", env.now_crossing());
    env.directed_flush();
    for (int i = 0; i < 10; i++) env.random_phase(i);
    env.settle();

    $display(
        "depth %0d: %0d checks, %0d directed, %0d records (%0d stale), %0d lost hits in %0d clocks",
        BUFFER_DEPTH, checks, directed_checks, records_checked, stale_records, model.lost_total,
        lost_clocks);
    $display(
        "model: %0d entries, %0d trigger_matches, %0d expiries, %0d moved hits, %0d released by walk",
        model.allocations, model.trigger_matches, model.expiries, model.moved_hits,
        model.association_releases);
    $display("flush: %0d flushes, %0d entries released, %0d kept, %0d met a reader", model.flushes,
             model.flushed_entries, model.kept_by_flush, flush_readers);
    $display("loss bit: %0d crossings, %0d clocks", loss_crossings, loss_clocks);
    $display("discriminator: rises by phase %p, falls by phase %p, %0d random glitches",
             rises_in_phase, falls_in_phase, glitches_driven);
    if (errors != 0) $fatal(1, "%0d failures", errors);
    for (int phase = 0; phase < PHASES; phase++) begin
      if (rises_in_phase[phase] == 0 || falls_in_phase[phase] == 0) begin
        $fatal(1, "FAIL: no discriminator edge driven in phase %0d", phase);
      end
    end
    if (glitches_driven == 0) $fatal(1, "FAIL: no glitch driven between two samples");
    if (checks == 0 || records_checked == 0 || directed_checks == 0 || model.moved_hits == 0 ||
        model.lost_total == 0 || loss_crossings == 0 || loss_clocks != PHASES * loss_crossings ||
        stale_records == 0 || model.flushed_entries == 0 ||
        model.kept_by_flush == 0 || flush_readers < 2) begin
      $fatal(1, "FAIL: the test did not exercise the region");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
