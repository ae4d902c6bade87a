// Event builder alone: crafted root beats, limits, runs, recoveries and upsets against the model.
module tb_event_builder
  import omr_pkg::*;
  import tb_event_model_pkg::*;
#(
    parameter int unsigned NUM_TAGS = 8
);

  localparam longint unsigned CYCLE_LIMIT = 4_000_000;
  localparam int unsigned FULL_MATRIX = MAX_CORE_COLS * MAX_CORE_ROWS * REGIONS_PER_CORE;

  `include "builder_bench.svh"

  // KNOBS
  typedef struct {
    string       name;
    int unsigned events;
    int unsigned event_limit;
    int unsigned watchdog_limit;
    int unsigned ready_percent;
    int unsigned root_percent;
    int unsigned desc_percent;
    int unsigned push_percent;        // a staged descriptor enters the FIFO on an edge
    int unsigned empty_percent;
    int unsigned run_percent;
    int unsigned max_records;
    int unsigned repeat_percent;      // record takes the key of the one before it
    int unsigned pair_percent;        // two words in a beat when allowed
    int unsigned stale_percent;
    int unsigned tag_error_percent;
    int unsigned lost_token_percent;
    int unsigned mix_percent;         // next tag joins the last beat after a lost token
    int unsigned token_pause;         // clocks before a token beat is offered
    int unsigned upset_percent;       // per clock, in tenths of a percent
  } knobs_t;

  knobs_t     knobs;

  // DESIGN
  logic       root_valid;
  tree_beat_t root;
  logic       root_ready;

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
      .desc_count_i    (desc_count),
      .root_valid_i    (root_valid),
      .root_i          (root),
      .root_ready_o    (root_ready),
      .evt_valid_o     (evt_valid),
      .evt_o           (evt),
      .evt_ready_i     (evt_ready),
      .release_valid_o (release_valid),
      .release_tag_o   (release_tag),
      .recover_o       (recover),
      .flush_i         (flush),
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

  // A trigger as the trigger manager would push it, with the words its tag
  // will bring to the root. The beats enter the root stream only when the
  // descriptor is pushed, because the matrix sees the tag no earlier.
  class staged_event;
    event_desc_t desc;
    bit coalesced;
    tree_word_t words[$];
    int pairs[$];  // beat sizes, empty for random packing
    bit lost_token;
    int unsigned first_pause;  // clocks the first beat waits at the root
  endclass

  event_checker              scoreboard = new("builder");
  staged_event               stage_queue                                                     [$];
  root_item_t                root_queue                                                      [$];
  event_desc_t               desc_queue                                                      [$];
  bit                        coalesced_queue                                                 [$];
  logic         [ TAG_W-1:0] free_tags                                                       [$];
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
  int unsigned               window_conversions;  // triggers in a window that became empty
  int unsigned               mixed_beats;  // a record and a word of the next tag in one beat
  int unsigned               flush_countdown;
  bit                        last_lost;  // the latest tagged event pushed lost its token
  logic         [L1ID_W-1:0] next_l1id;

  function automatic void check(bit condition, string text);
    checks++;
    if (!condition) begin
      errors++;
      $display("FAIL tb: %s", text);
    end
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

  function automatic tree_word_t token_word(logic [TAG_W-1:0] tag);
    tree_word_t word;
    word       = '0;
    word.token = 1'b1;
    word.tag   = tag;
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

  function automatic void pack_sized(tree_word_t words[$], int pairs[$]);
    root_item_t  item;
    int unsigned index;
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
  endfunction

  // FIFO push of one staged trigger. A trigger in a recovery window gets no
  // tag, so it becomes an empty event and its tag goes back to the pool.
  function automatic void push_staged(bit held, bit head_offered);
    staged_event item = stage_queue.pop_front();
    tree_word_t words[$];
    int unsigned first;
    bit mixable;
    if (!item.desc.empty && held) begin
      free_tags.push_back(item.desc.tag);
      item.desc.empty = 1'b1;
      item.desc.tag   = '0;
      window_conversions++;
    end
    desc_queue.push_back(item.desc);
    coalesced_queue.push_back(item.coalesced);
    if (item.desc.empty) return;

    words   = item.words;
    // After a lost token the next tag can share the last beat of the one
    // before, unless that beat is on offer.
    mixable = root_queue.size() >= 2 || (root_queue.size() == 1 && !head_offered);
    if (mixable) begin
      mixable = root_queue[$].beat.valid == 2'b01 && !root_queue[$].beat.word[0].token;
    end
    if (last_lost && mixable && chance(knobs.mix_percent)) begin
      root_queue[$].beat.valid[1] = 1'b1;
      root_queue[$].beat.word[1]  = words.pop_front();
      mixed_beats++;
    end
    first = root_queue.size();
    if (item.pairs.size() > 0) pack_sized(words, item.pairs);
    else pack(words);
    if (root_queue.size() > first) root_queue[first].pause += item.first_pause;
    last_lost = item.lost_token;
  endfunction

  task automatic stage(staged_event item);
    while (desc_queue.size() + stage_queue.size() >= EVENT_FIFO_DEPTH) @(posedge clk);
    stage_queue.push_back(item);
  endtask

  function automatic event_desc_t new_desc(bit empty, int unsigned run_count);
    event_desc_t desc_item;
    desc_item = '0;
    desc_item.l1id = next_l1id;
    desc_item.bcid = BCID_W'($urandom);
    desc_item.trigger_tag = TRIG_TAG_W'($urandom);
    desc_item.position = POS_W'($urandom);
    desc_item.empty = empty;
    desc_item.lost = ($urandom_range(99) < 30);
    desc_item.run_count = L1ID_W'(run_count);
    next_l1id += (run_count == 0) ? L1ID_W'(1) : L1ID_W'(run_count);
    return desc_item;
  endfunction

  task automatic take_tag(output logic [TAG_W-1:0] tag);
    while (free_tags.size() == 0) @(posedge clk);
    free_tags.shuffle();
    tag = free_tags.pop_front();
  endtask

  task automatic empty_event(int unsigned run_count, bit coalesced);
    staged_event item = new();
    item.desc = new_desc(1'b1, run_count);
    item.coalesced = coalesced;
    stage(item);
  endtask

  // Words of one tag, with a lost or foreign token on request.
  task automatic tagged_event(tree_word_t records[$], bit lose_token = 1'b0,
                              bit foreign_token = 1'b0, int unsigned first_pause = 0);
    int no_pairs[$];
    tagged_sized(records, no_pairs, lose_token, foreign_token, first_pause);
  endtask

  task automatic tagged_sized(tree_word_t records[$], int pairs[$], bit lose_token = 1'b0,
                              bit foreign_token = 1'b0, int unsigned first_pause = 0);
    staged_event item = new();
    logic [TAG_W-1:0] tag;
    take_tag(tag);
    item.desc = new_desc(1'b0, 1);
    item.desc.tag = tag;
    foreach (records[i]) begin
      tree_word_t word = records[i];
      if (word.tag == '1) word.tag = tag ^ TAG_W'(2);  // marked foreign by the caller
      else word.tag = tag;
      item.words.push_back(word);
    end
    if (!lose_token) item.words.push_back(token_word(foreign_token ? tag ^ TAG_W'(1) : tag));
    item.lost_token = lose_token;
    item.pairs = pairs;
    item.first_pause = first_pause;
    stage(item);
  endtask

  task automatic random_event();
    staged_event item;
    tree_word_t word;
    int unsigned kind;
    logic [TAG_W-1:0] tag;
    kind = $urandom_range(99);
    if (kind < knobs.empty_percent) begin
      empty_event(1, chance(30));  // some are runs of one event
    end else if (kind < knobs.empty_percent + knobs.run_percent) begin
      empty_event($urandom_range(8, 2), chance(80));
    end else begin
      item = new();
      take_tag(tag);
      item.desc = new_desc(1'b0, 1);
      item.desc.tag = tag;
      repeat ($urandom_range(
          knobs.max_records
      )) begin
        if (item.words.size() > 0 && chance(knobs.repeat_percent)) begin
          word = random_record(tag);
          word.column = item.words[$].column;
          word.core_row = item.words[$].core_row;
          word.region = item.words[$].region;
        end else begin
          word = random_record(tag);
        end
        item.words.push_back(word);
      end
      item.lost_token = chance(knobs.lost_token_percent);
      if (!item.lost_token) begin
        item.words.push_back(token_word(chance(knobs.tag_error_percent) ? tag ^ TAG_W'(1) : tag));
      end
      stage(item);
    end
  endtask

  // Words from keys given as column*100 + core_row*10 + region, then the token.
  task automatic keyed_event(int keys[$], int pairs[$]);
    tree_word_t records[$];
    foreach (keys[i]) begin
      tree_word_t word = random_record('0);
      word.stale = 1'b0;
      word.tag = '0;
      word.column = COL_W'(keys[i] / 100);
      word.core_row = ROW_W'((keys[i] / 10) % 10);
      word.region = REGION_W'(keys[i] % 10);
      records.push_back(word);
    end
    tagged_sized(records, pairs);
  endtask

  // Distinct records in merge-tree order over the full-size matrix.
  task automatic long_event(int unsigned records);
    tree_word_t words[$];
    for (int unsigned i = 0; i < records; i++) begin
      tree_word_t word = random_record('0);
      word.stale = 1'b0;
      word.tag = '0;
      word.region = REGION_W'(i % REGIONS_PER_CORE);
      word.core_row = ROW_W'(i / REGIONS_PER_CORE % MAX_CORE_ROWS);
      word.column = COL_W'(i / (REGIONS_PER_CORE * MAX_CORE_ROWS));
      words.push_back(word);
    end
    tagged_event(words);
  endtask

  function automatic tree_word_t plain_record(int unsigned key, bit foreign = 1'b0);
    tree_word_t word = random_record('0);
    word.stale = 1'b0;
    word.tag = foreign ? '1 : '0;
    word.column = COL_W'(key / 100);
    word.core_row = ROW_W'((key / 10) % 10);
    word.region = REGION_W'(key % 10);
    return word;
  endfunction

  // BENCH CLOCK
  // Every input handshake, the model, the FIFO push and the drivers run in
  // this one block, in the order of the clock edge.
  int unsigned pause_left;
  bit          pause_armed;
  evt_beat_t   evt_held;
  logic        evt_waiting;
  bit          upset_pending;

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_valid <= 1'b0;
      desc_count <= '0;
      root_valid <= 1'b0;
      evt_ready  <= 1'b0;
      flush      <= 1'b0;
      pause_armed = 1'b0;
      evt_waiting <= 1'b0;
    end else begin
      // clock that ends here
      scoreboard.clock(recover, int'(desc_count), bx_strobe, evt_ready);
      if (recover) flush_countdown = clocks_to_flush(phase_count);
      else if (flush_countdown > 0) flush_countdown--;

      // From R to A every root beat is taken and dropped.
      if (scoreboard.window() && root_valid) begin
        check(root_ready, "root beat held back inside the recovery window");
      end

      // handshakes
      if (desc_valid && desc_ready) begin
        scoreboard.desc_taken(desc_queue.pop_front(), coalesced_queue.pop_front());
      end
      if (root_valid && root_ready) begin
        scoreboard.beat_taken(root);
        if (root.valid == 2'b11 && same_key(
                root.word[0], root.word[1]
            ) && !root.word[1].token && root.word[0].tag == root.word[1].tag) begin
          double_duplicate_beats++;
        end
        void'(root_queue.pop_front());
        pause_armed = 1'b0;
      end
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

      // FIFO push, held from R to A
      if (stage_queue.size() > 0 && desc_queue.size() < EVENT_FIFO_DEPTH && chance(
              knobs.push_percent
          )) begin
        push_staged(scoreboard.window(), root_valid && !root_ready);
      end

      // A: the tree and the matrix are empty from here on
      if (flush) begin
        scoreboard.flush_seen();
        root_queue.delete();
        last_lost   = 1'b0;
        pause_armed = 1'b0;
      end

      // drivers
      desc_count <= FIFO_COUNT_W'(desc_queue.size());
      if (!desc_valid || desc_ready) begin
        if (desc_queue.size() > 0 && chance(knobs.desc_percent)) begin
          desc_valid     <= 1'b1;
          desc           <= desc_queue[0];
          desc_coalesced <= coalesced_queue[0];
        end else begin
          desc_valid <= 1'b0;
        end
      end

      if (!root_valid || root_ready || flush) begin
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
      flush <= (flush_countdown == 1);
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
            14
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
          11: `TB_UPSET(dut.u_watchdog_tmr.u_copy_c.value_q)
          12: `TB_UPSET(dut.u_recovery_tmr.u_copy_a.value_q)
          13: `TB_UPSET(dut.u_recovery_tmr.u_copy_b.value_q)
          default: `TB_UPSET(dut.u_recovery_tmr.u_copy_c.value_q)
        endcase
      end
    end
  end

  // PHASES
  function automatic knobs_t base_knobs(string name);
    knobs_t k;
    k.name               = name;
    k.events             = 400;
    k.event_limit        = 0;
    k.watchdog_limit     = 0;
    k.ready_percent      = 100;
    k.root_percent       = 100;
    k.desc_percent       = 100;
    k.push_percent       = 100;
    k.empty_percent      = 10;
    k.run_percent        = 10;
    k.max_records        = 10;
    k.repeat_percent     = 30;
    k.pair_percent       = 60;
    k.stale_percent      = 2;
    k.tag_error_percent  = 0;
    k.lost_token_percent = 0;
    k.mix_percent        = 50;
    k.token_pause        = 0;
    k.upset_percent      = 0;
    return k;
  endfunction

  task automatic configure(knobs_t k);
    knobs = k;
    event_limit = COUNT_W'(k.event_limit);
    watchdog_limit = 16'(k.watchdog_limit);
    scoreboard.event_limit = k.event_limit;
    scoreboard.watchdog_limit = k.watchdog_limit;
  endtask

  task automatic drain(string name);
    longint unsigned start;
    start = cycle;
    while (!scoreboard.idle() || stage_queue.size() > 0 || desc_queue.size() > 0
           || root_queue.size() > 0) begin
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
    knobs_t k;
    int     no_keys[$];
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
    empty_event(1, 1'b0);
    empty_event(5, 1'b0);
    empty_event(0, 1'b0);  // zero count taken as one event
    empty_event(1, 1'b1);  // run entry of one event
    empty_event(0, 1'b1);
    empty_event(3, 1'b1);
    drain(k.name);
    next_l1id = L1ID_W'(16'hFFFE);
    empty_event(4, 1'b0);  // L1ID wraps inside the run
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
    int unsigned conversions_before;
    k = base_knobs("watchdog hold");
    k.watchdog_limit = 4;
    k.empty_percent = 0;
    k.run_percent = 0;
    k.token_pause = 80;  // ten crossings
    k.events = 6;
    timeouts_before = scoreboard.timeouts_seen;
    conversions_before = window_conversions;
    random_phase(k);
    // A trigger pushed inside a recovery window is an empty event.
    check(
        scoreboard.timeouts_seen - timeouts_before == 6 - (window_conversions - conversions_before),
        "held tokens did not all time out");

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

  // RECOVERY CASES
  // Each case opens with a tagged event that cannot close, with records
  // still behind it in the root stream and a mix of descriptors behind it in
  // the FIFO. Triggers keep coming through the window.
  task automatic wait_window();
    longint unsigned start = cycle;
    while (!scoreboard.window()) begin
      @(posedge clk);
      if (cycle - start > 20_000) $fatal(1, "FAIL no recovery started");
    end
  endtask

  // A pause keeps the records of the held tags behind the open event, so its
  // watchdog comes first.
  task automatic held_descriptors(int unsigned first_pause = 0);
    tree_word_t records[$];
    empty_event(1, 1'b0);
    empty_event(4, 1'b1);
    records = '{plain_record(1), plain_record(12), plain_record(203)};
    tagged_event(records, 1'b0, 1'b0, first_pause);
    empty_event(1, 1'b1);
    records = '{plain_record(5)};
    tagged_event(records, 1'b0, 1'b0, first_pause);
    empty_event(0, 1'b0);
  endtask

  task automatic window_triggers();
    tree_word_t records[$];
    wait_window();
    repeat (3) begin
      records = '{plain_record(7), plain_record(8)};
      tagged_event(records);
      @(posedge clk);
    end
    empty_event(2, 1'b1);
  endtask

  task automatic recovery_phase();
    knobs_t k;
    tree_word_t records[$];
    int unsigned count_before;

    // watchdog with records still in the tree, held descriptors and window triggers
    k = base_knobs("recovery watchdog");
    k.watchdog_limit = 3;
    k.stale_percent = 0;
    k.mix_percent = 0;
    configure(k);
    count_before = scoreboard.watchdog_endings;
    records = '{plain_record(1), plain_record(2), plain_record(3), plain_record(4)};
    tagged_event(records, 1'b1);
    held_descriptors(400);
    window_triggers();
    drain(k.name);
    check(scoreboard.watchdog_endings == count_before + 1, "watchdog recovery with records held");

    // the timed-out event has records of its own still waiting
    k.name = "recovery watchdog, own records waiting";
    configure(k);
    count_before = scoreboard.watchdog_endings;
    records = '{plain_record(1), plain_record(2)};
    tagged_event(records, 1'b0, 1'b0, 400);
    held_descriptors(400);
    drain(k.name);
    check(scoreboard.watchdog_endings == count_before + 1,
          "watchdog recovery with own records held");

    // the next tag's first record reaches an event that lost its token
    k.name = "recovery lost token";
    k.watchdog_limit = 0;
    k.mix_percent = 50;
    configure(k);
    count_before = scoreboard.foreign_endings;
    records = '{plain_record(11), plain_record(12), plain_record(13)};
    tagged_sized(records, '{2, 1}, 1'b1);
    records = '{plain_record(21), plain_record(22)};
    tagged_event(records);
    held_descriptors();
    window_triggers();
    drain(k.name);
    check(scoreboard.foreign_endings == count_before + 1, "recovery on the next tag");

    // the next tag in slot 1 of the last beat of the lost event
    k.name = "recovery mixed beat";
    configure(k);
    count_before = mixed_beats;
    while (mixed_beats == count_before) begin
      records = '{plain_record(31), plain_record(32), plain_record(33)};
      tagged_sized(records, '{2, 1}, 1'b1);
      records = '{plain_record(41), plain_record(42)};
      tagged_event(records);
      drain(k.name);
    end

    // a root token and a record with another tag
    k.name = "recovery foreign token";
    configure(k);
    count_before = scoreboard.token_endings;
    records = '{plain_record(51), plain_record(52)};
    tagged_event(records, 1'b0, 1'b1);
    held_descriptors();
    drain(k.name);
    check(scoreboard.token_endings == count_before + 1,
          "recovery on a root token with another tag");
    k.name = "recovery foreign record";
    configure(k);
    records = '{plain_record(61), plain_record(62), plain_record(63, 1'b1), plain_record(64)};
    tagged_event(records);
    held_descriptors();
    drain(k.name);

    // output held back through the window
    k.name = "recovery under back-pressure";
    k.watchdog_limit = 2;
    k.ready_percent = 25;
    configure(k);
    count_before = scoreboard.held_back_recoveries;
    while (scoreboard.held_back_recoveries == count_before) begin
      records = '{plain_record(71), plain_record(72), plain_record(73)};
      tagged_event(records, 1'b1);
      held_descriptors();
      window_triggers();
      drain(k.name);
    end

    // a lost token with nothing behind it
    k = base_knobs("recovery alone");
    k.watchdog_limit = 5;
    configure(k);
    records = '{plain_record(81)};
    tagged_event(records, 1'b1);
    drain(k.name);
    records = '{plain_record(91), plain_record(92)};
    tagged_event(records);
    drain(k.name);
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
    k.push_percent = 50;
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
    recovery_phase();

    k = base_knobs("recovery random");
    k.watchdog_limit = 4;
    k.event_limit = 7;
    k.lost_token_percent = 8;
    k.tag_error_percent = 2;
    k.ready_percent = 70;
    k.root_percent = 60;
    k.desc_percent = 40;
    k.empty_percent = 15;
    k.run_percent = 15;
    k.events = 600;
    random_phase(k);

    k = base_knobs("recovery watchdog random");
    k.watchdog_limit = 2;
    k.token_pause = 20;
    k.lost_token_percent = 5;
    k.ready_percent = 90;
    k.desc_percent = 50;
    k.events = 300;
    random_phase(k);

    k = base_knobs("upsets");
    k.event_limit = 6;
    k.watchdog_limit = 3;
    k.ready_percent = 80;
    k.root_percent = 60;
    k.upset_percent = 20;
    k.tag_error_percent = 2;
    k.lost_token_percent = 3;
    random_phase(k);
    knobs.upset_percent = 0;
    repeat (4) @(posedge clk);

    // SUMMARY
    scoreboard.report();
    $display("tb: %0d checks, %0d errors, %0d double-duplicate beats, %0d tokens in slot 1",
             checks, errors, double_duplicate_beats, token_second_beats);
    $display("tb: %0d triggers made empty in a window, %0d mixed beats", window_conversions,
             mixed_beats);
    $display("pulses: %0d duplicate, %0d truncated, %0d watchdog; %0d upsets, %0d reported",
             duplicate_pulses, truncated_pulses, watchdog_pulses, upsets, upsets_seen);
    check(duplicate_pulses == scoreboard.duplicates_expected, "duplicate pulse count");
    check(truncated_pulses == scoreboard.truncated_seen, "truncated pulse count");
    check(watchdog_pulses == scoreboard.timeouts_seen, "watchdog pulse count");
    check(upsets > 0 && upsets_seen == upsets, "upsets not all reported");
    check(double_duplicate_beats > 0 && token_second_beats > 0, "beat corner cases not reached");
    check(scoreboard.tag_errors_seen > 0 && scoreboard.stale_seen > 0, "no tag error or stale");
    check(scoreboard.watchdog_endings > 20 && scoreboard.foreign_endings > 20,
          "too few recoveries of either kind");
    check(scoreboard.second_slot_endings > 0 && scoreboard.token_endings > 0,
          "no recovery on slot 1 or on a root token");
    check(
        scoreboard.flushed_tagged > 0 && scoreboard.flushed_empty > 0
          && scoreboard.flushed_runs > 0 && scoreboard.most_held >= 6,
        "held descriptors of every kind not reached");
    check(scoreboard.dropped_beats > 0 && window_conversions > 0 && mixed_beats > 0,
          "window corner cases not reached");
    check(scoreboard.held_back_recoveries > 0, "no recovery with the output held back");
    if (errors == 0 && scoreboard.errors == 0 && checks > 0 && scoreboard.checks > 0
        && scoreboard.events_done > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d model errors, %0d testbench errors", scoreboard.errors, errors);
    end
    $finish;
  end

endmodule
