// Event builder alone: crafted root beats, limits, runs, watchdog and upsets against the model.
module tb_event_builder
  import omr_pkg::*;
  import tb_event_model_pkg::*;
#(
    parameter int unsigned NUM_TAGS = 8
);

  localparam longint unsigned CYCLE_LIMIT = 2_000_000;
  localparam int unsigned FULL_MATRIX = MAX_CORE_COLS * MAX_CORE_ROWS * REGIONS_PER_CORE;

  // CLOCK, RESET, STROBE
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic bx_strobe;
  int unsigned phase_count;
  longint unsigned cycle;

  always #1 clk = ~clk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase_count <= 0;
    else phase_count <= (phase_count + 1) % PHASES;
  end
  assign bx_strobe = rst_n && (phase_count == PHASES - 1);

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "FAIL cycle limit reached");
  end

  // KNOBS
  typedef struct {
    string       name;
    int unsigned events;
    int unsigned event_limit;
    int unsigned watchdog_limit;
    int unsigned ready_percent;
    int unsigned root_percent;
    int unsigned desc_percent;
    int unsigned empty_percent;
    int unsigned run_percent;
    int unsigned max_records;
    int unsigned repeat_percent;     // record takes the key of the one before it
    int unsigned pair_percent;       // two words in a beat when allowed
    int unsigned stale_percent;
    int unsigned tag_error_percent;
    int unsigned token_pause;        // clocks before a token beat is offered
    int unsigned upset_percent;      // per clock, in tenths of a percent
  } knobs_t;

  knobs_t                    knobs;

  // DESIGN
  logic                      desc_valid;
  event_desc_t               desc;
  logic                      desc_coalesced;
  logic                      desc_ready;
  logic                      root_valid;
  tree_beat_t                root;
  logic                      root_ready;
  logic                      evt_valid;
  evt_beat_t                 evt;
  logic                      evt_ready;
  logic                      release_valid;
  logic        [  TAG_W-1:0] release_tag;
  logic        [COUNT_W-1:0] event_limit;
  logic        [       15:0] watchdog_limit;
  logic                      truncated;
  logic                      duplicate;
  logic                      watchdog;
  logic                      seu;

  omr_event_builder #(
      .NUM_TAGS(NUM_TAGS)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .bx_strobe_i     (bx_strobe),
      .desc_valid_i    (desc_valid),
      .desc_i          (desc),
      .desc_coalesced_i(desc_coalesced),
      .desc_ready_o    (desc_ready),
      .root_valid_i    (root_valid),
      .root_i          (root),
      .root_ready_o    (root_ready),
      .evt_valid_o     (evt_valid),
      .evt_o           (evt),
      .evt_ready_i     (evt_ready),
      .release_valid_o (release_valid),
      .release_tag_o   (release_tag),
      .event_limit_i   (event_limit),
      .watchdog_limit_i(watchdog_limit),
      .truncated_o     (truncated),
      .duplicate_o     (duplicate),
      .watchdog_o      (watchdog),
      .seu_o           (seu)
  );

  // MODEL STATE
  typedef struct {
    tree_beat_t  beat;
    int unsigned pause;
  } root_item_t;

  event_checker              scoreboard = new("builder");
  root_item_t                root_queue                  [$];
  event_desc_t               desc_queue                  [$];
  bit                        coalesced_queue             [$];
  logic         [ TAG_W-1:0] free_tags                   [$];
  int unsigned               desc_total;
  int unsigned               errors;
  int unsigned               checks;
  int unsigned               duplicate_pulses;
  int unsigned               truncated_pulses;
  int unsigned               watchdog_pulses;
  int unsigned               upsets;
  int unsigned               upsets_seen;
  int unsigned               seu_clocks;
  int unsigned               double_duplicate_beats;
  int unsigned               token_second_beats;
  logic         [L1ID_W-1:0] next_l1id;

  function automatic void check(bit condition, string text);
    checks++;
    if (!condition) begin
      errors++;
      $display("FAIL tb: %s", text);
    end
  endfunction

  function automatic int unsigned chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // STIMULUS
  function automatic tree_word_t random_record(logic [TAG_W-1:0] tag);
    tree_word_t word;
    word          = '0;
    word.tag      = tag;
    word.column   = COL_W'($urandom_range(2));
    word.core_row = ROW_W'($urandom_range(1));
    word.region   = REGION_W'($urandom_range(2));
    word.hit_map  = PIXELS_PER_REGION'($urandom_range(15, 1));
    for (int p = 0; p < PIXELS_PER_REGION; p++) begin
      if (word.hit_map[p]) word.tot[p] = TOT_W'($urandom_range(15, 1));
    end
    word.stale = chance(knobs.stale_percent);
    if (chance(knobs.tag_error_percent)) word.tag = tag ^ TAG_W'(1 << $urandom_range(TAG_W - 1));
    return word;
  endfunction

  // Beats of one tag: slot 1 only behind a record in slot 0, the token last.
  function automatic void pack(tree_word_t words[$]);
    root_item_t  item;
    int unsigned index;
    index = 0;
    while (index < words.size()) begin
      item.beat = '0;
      item.pause = 0;
      item.beat.valid[0] = 1'b1;
      item.beat.word[0] = words[index];
      index++;
      if (!item.beat.word[0].token && index < words.size() && chance(knobs.pair_percent)) begin
        item.beat.valid[1] = 1'b1;
        item.beat.word[1]  = words[index];
        index++;
      end
      if (item.beat.word[0].token || item.beat.word[1].token) item.pause = knobs.token_pause;
      if (item.beat.valid[1] && item.beat.word[1].token) token_second_beats++;
      root_queue.push_back(item);
    end
  endfunction

  task automatic add_event(event_desc_t desc_item, tree_word_t words[$], bit coalesced = 1'b0);
    expand(desc_item, coalesced, desc_total, words, knobs.event_limit, scoreboard.expected);
    if (!desc_item.empty) pack(words);
    desc_queue.push_back(desc_item);
    coalesced_queue.push_back(coalesced);
    desc_total++;
  endtask

  function automatic event_desc_t new_desc(bit empty, int unsigned run_count);
    event_desc_t desc_item;
    desc_item = '0;
    desc_item.l1id = next_l1id;
    desc_item.bcid = BCID_W'($urandom);
    desc_item.trigger_tag = TRIG_TAG_W'($urandom);
    desc_item.position = POS_W'($urandom);
    desc_item.empty = empty;
    desc_item.run_count = L1ID_W'(run_count);
    next_l1id += L1ID_W'(run_count);
    return desc_item;
  endfunction

  task automatic take_tag(output logic [TAG_W-1:0] tag);
    while (free_tags.size() == 0) @(posedge clk);
    free_tags.shuffle();
    tag = free_tags.pop_front();
  endtask

  task automatic random_event();
    event_desc_t desc_item;
    tree_word_t words[$];
    tree_word_t word;
    int unsigned kind;
    logic [TAG_W-1:0] tag;
    kind = $urandom_range(99);
    if (kind < knobs.empty_percent) begin
      add_event(new_desc(1'b1, 1), words, chance(30));  // some are runs of one event
    end else if (kind < knobs.empty_percent + knobs.run_percent) begin
      add_event(new_desc(1'b1, $urandom_range(8, 2)), words, chance(80));
    end else begin
      take_tag(tag);
      desc_item = new_desc(1'b0, 1);
      desc_item.tag = tag;
      repeat ($urandom_range(
          knobs.max_records
      )) begin
        if (words.size() > 0 && chance(knobs.repeat_percent)) begin
          word = random_record(tag);
          word.column = words[$].column;
          word.core_row = words[$].core_row;
          word.region = words[$].region;
        end else begin
          word = random_record(tag);
        end
        words.push_back(word);
      end
      word = '0;
      word.token = 1'b1;
      word.tag = chance(knobs.tag_error_percent) ? tag ^ TAG_W'(1) : tag;
      words.push_back(word);
      add_event(desc_item, words);
    end
  endtask

  // Words from keys given as column*100 + core_row*10 + region, then the token.
  task automatic keyed_event(int keys[$], int pairs[$]);
    event_desc_t desc_item;
    tree_word_t words[$];
    tree_word_t word;
    root_item_t item;
    logic [TAG_W-1:0] tag;
    int unsigned index;
    take_tag(tag);
    desc_item = new_desc(1'b0, 1);
    desc_item.tag = tag;
    foreach (keys[i]) begin
      word = random_record(tag);
      word.stale = 1'b0;
      word.tag = tag;
      word.column = COL_W'(keys[i] / 100);
      word.core_row = ROW_W'((keys[i] / 10) % 10);
      word.region = REGION_W'(keys[i] % 10);
      words.push_back(word);
    end
    word = '0;
    word.token = 1'b1;
    word.tag = tag;
    words.push_back(word);
    expand(desc_item, 1'b0, desc_total, words, knobs.event_limit, scoreboard.expected);
    desc_queue.push_back(desc_item);
    coalesced_queue.push_back(1'b0);
    desc_total++;

    // pairs lists the beat sizes in order
    index = 0;
    foreach (pairs[i]) begin
      item.beat = '0;
      item.pause = 0;
      item.beat.valid[0] = 1'b1;
      item.beat.word[0] = words[index++];
      if (pairs[i] == 2) begin
        item.beat.valid[1] = 1'b1;
        item.beat.word[1]  = words[index++];
      end
      root_queue.push_back(item);
    end
    if (index != words.size()) $fatal(1, "FAIL directed beat sizes do not match the words");
  endtask

  // Distinct records in merge-tree order over the full-size matrix.
  task automatic long_event(int unsigned records);
    event_desc_t desc_item;
    tree_word_t words[$];
    tree_word_t word;
    logic [TAG_W-1:0] tag;
    take_tag(tag);
    desc_item = new_desc(1'b0, 1);
    desc_item.tag = tag;
    for (int unsigned i = 0; i < records; i++) begin
      word = random_record(tag);
      word.stale = 1'b0;
      word.tag = tag;
      word.region = REGION_W'(i % REGIONS_PER_CORE);
      word.core_row = ROW_W'(i / REGIONS_PER_CORE % MAX_CORE_ROWS);
      word.column = COL_W'(i / (REGIONS_PER_CORE * MAX_CORE_ROWS));
      words.push_back(word);
    end
    word = '0;
    word.token = 1'b1;
    word.tag = tag;
    words.push_back(word);
    add_event(desc_item, words);
  endtask

  // DRIVERS
  int unsigned pause_left;
  bit          pause_armed;

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_valid  <= 1'b0;
      root_valid  <= 1'b0;
      evt_ready   <= 1'b0;
      pause_armed <= 1'b0;
    end else begin
      if (desc_valid && desc_ready) begin
        scoreboard.desc_taken(desc_queue.pop_front());
        void'(coalesced_queue.pop_front());
      end
      if (!desc_valid || desc_ready) begin
        if (desc_queue.size() > 0 && chance(knobs.desc_percent)) begin
          desc_valid     <= 1'b1;
          desc           <= desc_queue[0];
          desc_coalesced <= coalesced_queue[0];
        end else begin
          desc_valid <= 1'b0;
        end
      end

      if (root_valid && root_ready) begin
        void'(root_queue.pop_front());
        pause_armed = 1'b0;
      end
      if (!root_valid || root_ready) begin
        root_valid <= 1'b0;
        if (root_queue.size() > 0) begin
          if (!pause_armed) begin
            pause_armed = 1'b1;
            pause_left  = root_queue[0].pause;
          end
          if (pause_left > 0) begin
            pause_left--;
          end else if (chance(knobs.root_percent)) begin
            root_valid <= 1'b1;
            root       <= root_queue[0].beat;
          end
        end
      end

      evt_ready <= chance(knobs.ready_percent);
    end
  end

  // MONITORS
  evt_beat_t   evt_held;
  logic        evt_waiting;
  tree_beat_t  root_held;
  logic        root_waiting;
  event_desc_t desc_held;
  logic        desc_waiting;
  bit          upset_pending;

  always @(posedge clk) begin
    if (rst_n) begin
      scoreboard.clock(bx_strobe, evt_ready);

      if (evt_waiting) check(evt_valid && evt == evt_held, "event beat changed while waiting");
      evt_waiting <= evt_valid && !evt_ready;
      evt_held    <= evt;
      if (evt_valid && evt_ready) scoreboard.beat(evt);

      if (release_valid) begin
        scoreboard.release_seen(release_tag);
        free_tags.push_back(release_tag);
      end
      if (duplicate) duplicate_pulses++;
      if (truncated) truncated_pulses++;
      if (watchdog) watchdog_pulses++;
      if (seu) seu_clocks++;
      if (upset_pending) begin
        check(seu, "upset not reported on seu_o");
        if (seu) upsets_seen++;
      end
      if (root_valid && root_ready && root.valid == 2'b11 && root.word[0].column == root.word[1].column
          && root.word[0].core_row == root.word[1].core_row
          && root.word[0].region == root.word[1].region && !root.word[1].token) begin
        double_duplicate_beats++;
      end
    end else begin
      evt_waiting <= 1'b0;
    end
  end

  // UPSETS
  // One copy of one triplicated register takes a flipped bit for one clock
  // edge. The voter must hide it and seu_o must report it.
  `define TB_UPSET(PATH)                                   \
    begin                                                  \
      automatic logic [$bits(PATH)-1:0] value = PATH;      \
      value[$urandom_range($bits(PATH) - 1)] ^= 1'b1;      \
      force PATH = value;                                  \
      upset_pending = 1'b1;                                \
      @(negedge clk);                                      \
      release PATH;                                        \
      upset_pending = 1'b0;                                \
    end

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && $urandom_range(999) < knobs.upset_percent) begin
        upsets++;
        case ($urandom_range(
            11
        ))
          0: `TB_UPSET(dut.u_control_tmr.u_copy_a.value_q)
          1: `TB_UPSET(dut.u_control_tmr.u_copy_b.value_q)
          2: `TB_UPSET(dut.u_control_tmr.u_copy_c.value_q)
          3: `TB_UPSET(dut.u_run_tmr.u_copy_a.value_q)
          4: `TB_UPSET(dut.u_run_tmr.u_copy_b.value_q)
          5: `TB_UPSET(dut.u_run_tmr.u_copy_c.value_q)
          6: `TB_UPSET(dut.u_trailer_tmr.u_copy_a.value_q)
          7: `TB_UPSET(dut.u_trailer_tmr.u_copy_b.value_q)
          8: `TB_UPSET(dut.u_trailer_tmr.u_copy_c.value_q)
          9: `TB_UPSET(dut.u_watchdog_tmr.u_copy_a.value_q)
          10: `TB_UPSET(dut.u_watchdog_tmr.u_copy_b.value_q)
          default: `TB_UPSET(dut.u_watchdog_tmr.u_copy_c.value_q)
        endcase
      end
    end
  end

  // PHASES
  function automatic knobs_t base_knobs(string name);
    knobs_t k;
    k.name              = name;
    k.events            = 400;
    k.event_limit       = 0;
    k.watchdog_limit    = 0;
    k.ready_percent     = 100;
    k.root_percent      = 100;
    k.desc_percent      = 100;
    k.empty_percent     = 10;
    k.run_percent       = 10;
    k.max_records       = 10;
    k.repeat_percent    = 30;
    k.pair_percent      = 60;
    k.stale_percent     = 2;
    k.tag_error_percent = 0;
    k.token_pause       = 0;
    k.upset_percent     = 0;
    return k;
  endfunction

  task automatic configure(knobs_t k);
    knobs = k;
    event_limit = COUNT_W'(k.event_limit);
    watchdog_limit = 16'(k.watchdog_limit);
    scoreboard.watchdog_limit = k.watchdog_limit;
  endtask

  task automatic drain(string name);
    longint unsigned start;
    start = cycle;
    while (!scoreboard.idle() || desc_queue.size() > 0 || root_queue.size() > 0) begin
      @(posedge clk);
      if (cycle - start > 200_000) begin
        $display("FAIL phase %s did not drain: %0d events, %0d beats, %0d descriptors left", name,
                 scoreboard.expected.size(), root_queue.size(), desc_queue.size());
        $fatal(1, "FAIL drain");
      end
    end
    repeat (4) @(posedge clk);
    $display("phase %s done at cycle %0d", name, cycle);
  endtask

  task automatic random_phase(knobs_t k);
    configure(k);
    repeat (k.events) begin
      random_event();
      if (chance(20)) repeat ($urandom_range(20)) @(posedge clk);
    end
    drain(k.name);
  endtask

  task automatic directed_phase();
    knobs_t     k;
    tree_word_t no_words[$];
    int         no_keys [$];
    k = base_knobs("directed");
    k.stale_percent = 0;
    k.event_limit = 3;
    configure(k);
    keyed_event('{100, 100}, '{2, 1});  // duplicate inside a beat
    keyed_event('{100, 101, 101, 102}, '{2, 2, 1});  // duplicate across beats
    keyed_event('{11, 11, 11, 12},
                '{1, 2, 2});  // two duplicates in one beat, token behind a record
    keyed_event('{11, 11, 11, 11, 11, 11}, '{1, 2, 2, 2});  // back-to-back double duplicates
    keyed_event('{1, 2, 3, 4, 5}, '{2, 2, 2});  // limit inside a beat
    keyed_event('{1, 2, 2, 3, 3, 4}, '{2, 1, 2, 2});  // duplicates do not count to the limit
    keyed_event('{1, 2, 3, 4, 4}, '{1, 2, 2, 1});  // duplicate after the limit
    keyed_event(no_keys, '{1});  // lone token
    keyed_event('{305, 405, 505}, '{2, 2});  // adjacent columns, one row and region
    add_event(new_desc(1'b1, 1), no_words);
    add_event(new_desc(1'b1, 5), no_words);
    add_event(new_desc(1'b1, 0), no_words);  // zero count taken as one event
    add_event(new_desc(1'b1, 1), no_words, 1'b1);  // run entry of one event
    add_event(new_desc(1'b1, 0), no_words, 1'b1);
    add_event(new_desc(1'b1, 3), no_words, 1'b1);
    next_l1id = L1ID_W'(16'hFFFE);
    add_event(new_desc(1'b1, 4), no_words);  // L1ID wraps inside the run
    drain(k.name);

    // no limit, long event
    k.event_limit = 0;
    configure(k);
    keyed_event('{1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12}, '{2, 2, 2, 2, 2, 2, 1});
    long_event(4100);
    drain("directed no limit");
    check(int'(scoreboard.last_trailer.count) == 4100 && !scoreboard.last_trailer.truncated,
          "4100 records with no limit");
    long_event(FULL_MATRIX);
    drain("directed full matrix");
    check(int'(scoreboard.last_trailer.count) == FULL_MATRIX && !scoreboard.last_trailer.truncated,
          "full matrix with no limit");

    // limits around the event size
    for (int step = -1; step <= 1; step++) begin
      limit_case(4100, 4100 + step);
      limit_case(FULL_MATRIX, FULL_MATRIX + step);
    end
  endtask

  // One event under a limit, its trailer also checked against the limit rule.
  task automatic limit_case(int unsigned records, int unsigned limit);
    knobs_t k;
    int unsigned kept;
    k = base_knobs($sformatf("%0d records, limit %0d", records, limit));
    k.stale_percent = 0;
    k.event_limit = limit;
    configure(k);
    long_event(records);
    drain(k.name);
    kept = (records > limit) ? limit : records;
    check(
        int'(scoreboard.last_trailer.count) == kept
          && scoreboard.last_trailer.truncated == (records > limit),
        $sformatf(
        "%s: trailer count %0d, truncated %0d",
        k.name,
        scoreboard.last_trailer.count,
        scoreboard.last_trailer.truncated
        ));
  endtask

  task automatic watchdog_phase();
    knobs_t k;
    int unsigned timeouts_before;
    k = base_knobs("watchdog hold");
    k.watchdog_limit = 4;
    k.empty_percent = 0;
    k.run_percent = 0;
    k.token_pause = 80;  // ten crossings
    k.events = 6;
    timeouts_before = scoreboard.timeouts_seen;
    random_phase(k);
    check(scoreboard.timeouts_seen - timeouts_before == 6, "held tokens did not all time out");

    k.name = "watchdog short";
    k.token_pause = 12;
    k.max_records = 2;
    timeouts_before = scoreboard.timeouts_seen;
    random_phase(k);
    check(scoreboard.timeouts_seen == timeouts_before, "short events timed out");

    // With evt_ready low in every crossing nothing counts, however long the wait.
    k.name = "watchdog back-pressured";
    k.token_pause = 120;
    k.ready_percent = 30;
    timeouts_before = scoreboard.timeouts_seen;
    random_phase(k);
    check(scoreboard.timeouts_seen == timeouts_before, "back-pressured events timed out");

    k.name = "watchdog random";
    k.watchdog_limit = 2;
    k.token_pause = 0;
    k.root_percent = 20;
    k.ready_percent = 95;
    k.max_records = 10;
    k.events = 150;
    random_phase(k);
  endtask

  initial begin
    knobs_t k;
    configure(base_knobs("reset"));
    for (int unsigned tag = 0; tag < NUM_TAGS; tag++) free_tags.push_back(TAG_W'(tag));
    next_l1id = '0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    directed_phase();

    k = base_knobs("free flow");
    random_phase(k);

    k = base_knobs("back-pressure");
    k.ready_percent = 50;
    k.root_percent = 50;
    k.desc_percent = 50;
    random_phase(k);

    k = base_knobs("limit 1");
    k.event_limit = 1;
    random_phase(k);

    k = base_knobs("limit 2");
    k.event_limit = 2;
    k.ready_percent = 70;
    random_phase(k);

    k = base_knobs("limit 5 with tag errors");
    k.event_limit = 5;
    k.tag_error_percent = 5;
    k.root_percent = 70;
    random_phase(k);

    watchdog_phase();

    k = base_knobs("upsets");
    k.event_limit = 6;
    k.watchdog_limit = 3;
    k.ready_percent = 80;
    k.root_percent = 60;
    k.upset_percent = 20;
    k.tag_error_percent = 2;
    random_phase(k);
    knobs.upset_percent = 0;
    repeat (4) @(posedge clk);

    // SUMMARY
    scoreboard.report();
    $display("tb: %0d checks, %0d errors, %0d double-duplicate beats, %0d tokens in slot 1",
             checks, errors, double_duplicate_beats, token_second_beats);
    $display("pulses: %0d duplicate, %0d truncated, %0d watchdog; %0d upsets, %0d reported",
             duplicate_pulses, truncated_pulses, watchdog_pulses, upsets, upsets_seen);
    check(duplicate_pulses == scoreboard.duplicates_expected, "duplicate pulse count");
    check(truncated_pulses == scoreboard.truncated_seen, "truncated pulse count");
    check(watchdog_pulses == scoreboard.timeouts_seen, "watchdog pulse count");
    check(upsets > 0 && upsets_seen == upsets, "upsets not all reported");
    check(double_duplicate_beats > 0 && token_second_beats > 0, "beat corner cases not reached");
    check(scoreboard.tag_errors_seen > 0 && scoreboard.stale_seen > 0, "no tag error or stale");
    if (errors == 0 && scoreboard.errors == 0 && checks > 0 && scoreboard.checks > 0
        && scoreboard.events_done > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d model errors, %0d testbench errors", scoreboard.errors, errors);
    end
    $finish;
  end

endmodule
