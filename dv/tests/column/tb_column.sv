// Column drain against a model of the readout order, with a behavioural region model.
`timescale 1ns / 1ps

module tb_column;
  import omr_pkg::*;

  parameter int unsigned CORE_ROWS = 6;
  parameter int unsigned NUM_TAGS = 8;
  parameter int unsigned EVENTS = 600;

  localparam int unsigned REGIONS = REGIONS_PER_CORE;
  localparam int unsigned PIXELS = PIXELS_PER_REGION;
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;
  localparam int unsigned WATCHDOG = 400_000;
  localparam int unsigned RESET_CLOCKS = 10;

  typedef logic [PIXELS-1:0][TOT_W-1:0] tot_t;

  typedef enum {
    READY_EARLY,  // readable when it is tagged
    READY_LATE,   // becomes readable well inside the stale wait
    READY_NEVER   // never readable, so read stale
  } ready_e;

  typedef struct {
    bit                used;
    bit                triggered;
    int unsigned       tag;
    logic [PIXELS-1:0] hit_map;
    tot_t              tot_final;
    tot_t              tot_partial;  // codes held while a pixel still counts
    longint            ready_at;
    ready_e            kind;
  } entry_t;

  typedef struct {
    longint      at;
    int unsigned row;
    int unsigned region;
    int unsigned slot;
  } match_t;

  `include "column_bench.svh"

  // CROSSING PHASE
  int phase = 0;

  always @(posedge clk) begin
    phase <= (phase + 1) % PHASES;
  end

  // BROADCAST
  // tap_* is what the spine delivers; core_* is the registered copy the
  // regions and readouts see one clock later.
  logic             tap_trig_valid = 1'b0;
  logic [TAG_W-1:0] tap_trig_tag = '0;
  logic             tap_flush = 1'b0;
  logic             core_strobe;
  logic             core_trig_valid;
  logic [TAG_W-1:0] core_trig_tag;
  logic             core_flush;  // the clock A of a flush, in the head and every core

  always @(posedge clk) begin
    core_trig_valid <= rst_n ? tap_trig_valid : 1'b0;
    core_trig_tag   <= tap_trig_tag;
    core_flush      <= rst_n ? tap_flush : 1'b0;
  end

  assign core_strobe = rst_n && (phase == PHASES - 1);

  // DESIGN UNDER TEST: HEAD AND ONE STAGE PER CORE
  logic                                               col_ready = 1'b0;
  logic      [  CORE_ROWS:0]                          bus_valid;
  col_word_t [  CORE_ROWS:0]                          bus_word;
  logic      [  CORE_ROWS:0]                          bus_ready;
  logic                                               head_seu;
  logic      [CORE_ROWS-1:0]                          core_seu;

  logic      [CORE_ROWS-1:0][  TAG_W-1:0]             read_tag;
  logic      [CORE_ROWS-1:0]                          read_active;
  logic      [CORE_ROWS-1:0][REGIONS-1:0]             m_tagged;
  logic      [CORE_ROWS-1:0][REGIONS-1:0]             m_readable;
  logic      [CORE_ROWS-1:0][REGIONS-1:0][PIXELS-1:0] m_hit_map;
  tot_t      [CORE_ROWS-1:0][REGIONS-1:0]             m_tot;
  logic      [CORE_ROWS-1:0][REGIONS-1:0]             read;
  logic      [CORE_ROWS-1:0][REGIONS-1:0]             m_match;
  logic      [CORE_ROWS-1:0][REGIONS-1:0][ TAG_W-1:0] m_match_tag;
  logic      [CORE_ROWS-1:0]                          hold;
  logic      [CORE_ROWS-1:0]                          token_take;
  logic      [CORE_ROWS-1:0][  TAG_W-1:0]             token_tag;
  logic      [CORE_ROWS-1:0]                          own_valid;
  col_word_t [CORE_ROWS-1:0]                          own_word;
  logic      [CORE_ROWS-1:0]                          own_ready;

  omr_column_head #(
      .NUM_TAGS(NUM_TAGS)
  ) u_head (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .trig_valid_i (tap_trig_valid),
      .trig_tag_i   (tap_trig_tag),
      .flush_i      (tap_flush),
      .token_valid_o(bus_valid[0]),
      .token_word_o (bus_word[0]),
      .token_ready_i(bus_ready[0]),
      .seu_o        (head_seu)
  );

  // The head adds one reset stage of its own, so the cores get one too.
  logic core_rst_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_rst_n <= 1'b0;
    end else begin
      core_rst_n <= 1'b1;
    end
  end

  for (genvar row = 0; row < CORE_ROWS; row++) begin : g_row
    omr_core_readout u_readout (
        .clk_i        (clk),
        .rst_ni       (core_rst_n),
        .core_row_i   (ROW_W'(row)),
        .flush_i      (core_flush),
        .strobe_i     (core_strobe),
        .trig_valid_i (core_trig_valid),
        .trig_tag_i   (core_trig_tag),
        .read_tag_o   (read_tag[row]),
        .read_active_o(read_active[row]),
        .tagged_i     (m_tagged[row]),
        .readable_i   (m_readable[row]),
        .hit_map_i    (m_hit_map[row]),
        .tot_i        (m_tot[row]),
        .read_o       (read[row]),
        .match_i      (m_match[row]),
        .match_tag_i  (m_match_tag[row]),
        .token_take_i (token_take[row]),
        .token_tag_i  (token_tag[row]),
        .hold_o       (hold[row]),
        .own_valid_o  (own_valid[row]),
        .own_word_o   (own_word[row]),
        .own_ready_i  (own_ready[row]),
        .seu_o        (core_seu[row])
    );

    omr_column_stage u_stage (
        .clk_i        (clk),
        .rst_ni       (core_rst_n),
        .flush_i      (core_flush),
        .hold_i       (hold[row]),
        .up_valid_i   (bus_valid[row]),
        .up_word_i    (bus_word[row]),
        .up_ready_o   (bus_ready[row]),
        .token_take_o (token_take[row]),
        .token_tag_o  (token_tag[row]),
        .own_valid_i  (own_valid[row]),
        .own_word_i   (own_word[row]),
        .own_ready_o  (own_ready[row]),
        .down_valid_o (bus_valid[row+1]),
        .down_word_o  (bus_word[row+1]),
        .down_ready_i (bus_ready[row+1])
    );
  end

  assign bus_ready[CORE_ROWS] = col_ready;

  // REGION MODEL
  entry_t entry[CORE_ROWS][REGIONS][NUM_TAGS];
  match_t scheduled[$];
  int unsigned released = 0;
  int unsigned flushed_entries = 0;

  function automatic int find_tagged(int unsigned row, int unsigned region, int unsigned tag);
    for (int slot = 0; slot < NUM_TAGS; slot++) begin
      if (entry[row][region][slot].used && entry[row][region][slot].triggered &&
          entry[row][region][slot].tag == tag) begin
        return slot;
      end
    end
    return -1;
  endfunction

  // Region outputs change only after a clock edge, like the region's own
  // combinational read port driven from registers.
  always @(negedge clk) begin
    for (int row = 0; row < CORE_ROWS; row++) begin
      for (int region = 0; region < REGIONS; region++) begin
        int slot;
        slot                    = read_active[row] ? find_tagged(row, region, read_tag[row]) : -1;
        m_tagged[row][region]   = slot >= 0;
        m_readable[row][region] = 1'b0;
        m_hit_map[row][region]  = '0;
        m_tot[row][region]      = '0;
        if (slot >= 0) begin
          m_readable[row][region] = clock_count >= entry[row][region][slot].ready_at;
          m_hit_map[row][region] = entry[row][region][slot].hit_map;
          m_tot[row][region] = m_readable[row][region] ? entry[row][region][slot].tot_final :
              entry[row][region][slot].tot_partial;
        end
      end
    end
  end

  // Matches land within TOKEN_DELAY of the broadcast, and match_o follows one clock later.
  always @(posedge clk) begin
    m_match <= '0;
    if (rst_n && !core_flush) begin
      for (int index = scheduled.size() - 1; index >= 0; index--) begin
        if (scheduled[index].at == clock_count) begin
          match_t match;
          match = scheduled[index];
          entry[match.row][match.region][match.slot].triggered = 1'b1;
          m_match[match.row][match.region] <= 1'b1;
          m_match_tag[match.row][match.region] <= TAG_W'(entry[match.row][match.region][match.slot].tag);
          scheduled.delete(index);
        end
      end
    end
  end

  // Releases and the stale-wait measurement. The target is taken before this
  // edge's releases, as the readout saw it during the clock. A record taken
  // in one clock reads its region in the next, unless a flush met the record,
  // and the readout skips that region while its entry is still tagged.
  longint      wait_start      [CORE_ROWS];
  int          wait_region     [CORE_ROWS];
  bit          stale_seen      [CORE_ROWS];
  int unsigned stale_timed = 0;
  bit          [REGIONS-1:0] read_expected[CORE_ROWS];
  int unsigned reads_checked = 0;

  always @(posedge clk) begin
    if (!rst_n || !core_rst_n) begin
      foreach (read_expected[row]) begin
        read_expected[row] = '0;
      end
    end else begin
      for (int row = 0; row < CORE_ROWS; row++) begin
        int target;

        check(read[row] == read_expected[row], $sformatf(
              "row %0d read regions %b, expected %b from the record of the clock before",
              row,
              read[row],
              read_expected[row]
              ));
        reads_checked += read_expected[row] != '0;

        target = -1;
        if (read_active[row]) begin
          for (int region = REGIONS - 1; region >= 0; region--) begin
            if (find_tagged(row, region, read_tag[row]) >= 0 && !read_expected[row][region]) begin
              target = region;
            end
          end
        end
        if (target != wait_region[row] || target < 0) begin
          wait_region[row] = target;
          wait_start[row]  = clock_count;
          stale_seen[row]  = 1'b0;
        end
        if (own_valid[row] && !own_word[row].token && own_word[row].stale && !stale_seen[row]) begin
          longint waited;
          waited = clock_count - wait_start[row];
          stale_seen[row] = 1'b1;
          stale_timed++;
          check(waited > (STALE_WAIT - 1) * PHASES && waited <= STALE_WAIT * PHASES, $sformatf(
                "row %0d offered a stale record after %0d clocks of waiting", row, waited));
        end

        for (int region = 0; region < REGIONS; region++) begin
          if (read[row][region]) begin
            int slot;
            slot = find_tagged(row, region, read_tag[row]);
            check(read_active[row] && slot >= 0, $sformatf(
                  "row %0d read region %0d without an entry tagged %0d", row, region, read_tag[row]
                  ));
            if (slot >= 0) begin
              entry[row][region][slot].used = 1'b0;
              released++;
            end
          end
        end

        read_expected[row] = '0;
        if (own_valid[row] && own_ready[row] && !own_word[row].token) begin
          read_expected[row][own_word[row].region] = !core_flush;
          wait_region[row] = -2;
        end
      end

      // Every entry of a broadcast tag counts as triggered at the flush,
      // including those whose match the model has not placed yet.
      if (core_flush) begin
        foreach (scheduled[index]) begin
          entry[scheduled[index].row][scheduled[index].region][scheduled[index].slot].triggered = 1'b1;
        end
        scheduled.delete();
        for (int row = 0; row < CORE_ROWS; row++) begin
          for (int region = 0; region < REGIONS; region++) begin
            for (int slot = 0; slot < NUM_TAGS; slot++) begin
              if (entry[row][region][slot].used && entry[row][region][slot].triggered) begin
                entry[row][region][slot].used = 1'b0;
                flushed_entries++;
              end
            end
          end
        end
      end
    end
  end

  // EXPECTED COLUMN OUTPUT
  col_word_t   expected       [        $];
  int unsigned free_tags      [        $];
  longint      broadcast_at   [ NUM_TAGS];
  int unsigned in_flight = 0;
  int unsigned absorbed       [CORE_ROWS] [$];  // tags in the order each core took them
  int unsigned broadcast_order[        $];

  function automatic col_word_t record_word(int unsigned row, int unsigned region, entry_t item);
    col_word_t word;
    tot_t      codes;
    word = '0;
    codes = (item.kind == READY_NEVER) ? item.tot_partial : item.tot_final;
    word.stale = item.kind == READY_NEVER;
    word.tag = TAG_W'(item.tag);
    word.core_row = ROW_W'(row);
    word.region = REGION_W'(region);
    word.hit_map = item.hit_map;
    for (int pixel = 0; pixel < PIXELS; pixel++) begin
      word.tot[pixel] = item.hit_map[pixel] ? codes[pixel] : '0;
    end
    return word;
  endfunction

  function automatic entry_t random_entry(int unsigned tag, ready_e kind, longint now);
    entry_t item;
    item.used = 1'b1;
    item.triggered = 1'b0;
    item.tag = tag;
    item.kind = kind;
    do begin
      item.hit_map = PIXELS'($urandom);
    end while (item.hit_map == '0);
    for (int pixel = 0; pixel < PIXELS; pixel++) begin
      item.tot_final[pixel] = item.hit_map[pixel] ? TOT_W'($urandom_range(1, 15)) : '0;
      // Some pixels of a late or stuck entry are still counting and read as zero.
      item.tot_partial[pixel] = (kind != READY_EARLY && $urandom_range(0, 1)) ? '0 :
          item.tot_final[pixel];
    end
    case (kind)
      READY_EARLY: item.ready_at = 0;
      READY_LATE:  item.ready_at = now + PHASES * $urandom_range(1, 24);
      default:     item.ready_at = NEVER;
    endcase
    return item;
  endfunction

  function automatic int free_slot(int unsigned row, int unsigned region);
    for (int slot = 0; slot < NUM_TAGS; slot++) begin
      if (!entry[row][region][slot].used) begin
        return slot;
      end
    end
    return -1;
  endfunction

  // The token closes the tag's words, and the tap pulse lasts one clock.
  task automatic send_trigger(int unsigned tag, longint issue);
    expected.push_back('{token: 1'b1, tag: TAG_W'(tag), default: '0});
    broadcast_at[tag] = issue;
    broadcast_order.push_back(tag);
    in_flight++;
    tap_trig_valid = 1'b1;
    tap_trig_tag   = TAG_W'(tag);
    @(negedge clk);
    tap_trig_valid = 1'b0;
  endtask

  // One triggered crossing: entries for the listed regions, a tap pulse and the expected words.
  task automatic broadcast(int unsigned tag, int unsigned density, int unsigned late_percent,
                           int unsigned stuck_percent);
    longint issue;
    @(negedge clk);
    issue = clock_count + 1;  // the tap is driven now and reaches the regions one clock later
    for (int row = 0; row < CORE_ROWS; row++) begin
      for (int region = 0; region < REGIONS; region++) begin
        if ($urandom_range(0, 99) < density) begin
          ready_e kind;
          int     draw;
          int     slot;
          draw = $urandom_range(0, 99);
          kind = (draw < stuck_percent) ? READY_NEVER :
              (draw < stuck_percent + late_percent) ? READY_LATE : READY_EARLY;
          slot = free_slot(row, region);
          entry[row][region][slot] = random_entry(tag, kind, issue);
          scheduled.push_back('{at: issue + $urandom_range(0, TOKEN_DELAY - 1), row: row,
                              region: region, slot: slot});
          expected.push_back(record_word(row, region, entry[row][region][slot]));
        end
      end
    end
    send_trigger(tag, issue);
  endtask

  // A directed event: given regions of one core with given readiness.
  task automatic broadcast_directed(int unsigned tag, int unsigned row, int unsigned regions[$],
                                    ready_e kinds[$]);
    longint issue;
    @(negedge clk);
    issue = clock_count + 1;
    foreach (regions[index]) begin
      int slot;
      slot = free_slot(row, regions[index]);
      entry[row][regions[index]][slot] = random_entry(tag, kinds[index], issue);
      if (kinds[index] == READY_LATE) begin
        entry[row][regions[index]][slot].ready_at = issue + PHASES * 20;
      end
      scheduled.push_back('{at: issue + 2, row: row, region: regions[index], slot: slot});
    end
    // Expected order is by region, whatever order the list gave.
    for (int region = 0; region < REGIONS; region++) begin
      int slot;
      slot = -1;
      for (int candidate = 0; candidate < NUM_TAGS; candidate++) begin
        if (entry[row][region][candidate].used && entry[row][region][candidate].tag == tag) begin
          slot = candidate;
        end
      end
      if (slot >= 0) begin
        expected.push_back(record_word(row, region, entry[row][region][slot]));
      end
    end
    send_trigger(tag, issue);
  endtask

  // A directed event over several cores. A late entry becomes readable
  // late_clocks after the issue.
  task automatic broadcast_rows(int unsigned tag, int unsigned rows[$], int unsigned regions[$],
                                ready_e kinds[$], int unsigned late_clocks, output longint issue);
    @(negedge clk);
    issue = clock_count + 1;
    foreach (regions[index]) begin
      int slot;
      slot = free_slot(rows[index], regions[index]);
      entry[rows[index]][regions[index]][slot] = random_entry(tag, kinds[index], issue);
      if (kinds[index] == READY_LATE) begin
        entry[rows[index]][regions[index]][slot].ready_at = issue + late_clocks;
      end
      scheduled.push_back('{at: issue + 2, row: rows[index], region: regions[index], slot: slot});
    end
    for (int row = 0; row < CORE_ROWS; row++) begin
      for (int region = 0; region < REGIONS; region++) begin
        for (int slot = 0; slot < NUM_TAGS; slot++) begin
          if (entry[row][region][slot].used && !entry[row][region][slot].triggered &&
              entry[row][region][slot].tag == tag) begin
            expected.push_back(record_word(row, region, entry[row][region][slot]));
          end
        end
      end
    end
    send_trigger(tag, issue);
  endtask

  // COLUMN OUTPUT MONITOR
  col_word_t   held_word;
  bit          held = 1'b0;
  int unsigned words_seen = 0;
  int unsigned tokens_seen = 0;
  int unsigned stale_seen_out = 0;
  longint      last_record_at                                              [CORE_ROWS];
  bit          throughput_phase = 1'b0;
  int unsigned back_to_back = 0;

  // FLUSH BOOKKEEPING
  int unsigned flushes = 0;
  int unsigned flushed_words = 0;
  int unsigned flush_met_queue = 0;  // the head offered a token
  int unsigned flush_met_hold = 0;  // a core held a token
  int unsigned flush_met_words = 0;  // a column stage held a word
  int unsigned flush_met_stall = 0;  // the column output waited
  int unsigned flush_cleared = 0;  // clocks after a flush found empty
  bit          flush_after = 1'b0;
  longint      released_offset = 0;  // reads whose records a flush dropped

  // Words that moved on the edge that ends A left before the flush. The rest
  // of the expected words, and every tag in flight, go with it.
  task automatic apply_flush();
    for (int row = 0; row < CORE_ROWS; row++) begin
      int unsigned taken;
      taken = absorbed[row].size();
      check(taken <= broadcast_order.size(), $sformatf(
            "core %0d took %0d tokens for %0d broadcasts before a flush",
            row,
            taken,
            broadcast_order.size()
            ));
      for (int index = 0; index < taken && index < broadcast_order.size(); index++) begin
        check(absorbed[row][index] == broadcast_order[index], $sformatf(
              "core %0d took token %0d as number %0d before a flush, expected %0d",
              row,
              absorbed[row][index],
              index,
              broadcast_order[index]
              ));
      end
      absorbed[row].delete();
    end
    broadcast_order.delete();
    foreach (expected[index]) begin
      if (expected[index].token) begin
        free_tags.push_back(expected[index].tag);
      end else begin
        flushed_words++;
      end
    end
    expected.delete();
    in_flight = 0;
    flushes++;
    flush_met_queue += bus_valid[0];
    flush_met_hold += (hold != '0);
    flush_met_words += (bus_valid[CORE_ROWS:1] != '0);
    flush_met_stall += bus_valid[CORE_ROWS] && !col_ready;
  endtask

  always @(posedge clk) begin
    if (!rst_n || !core_rst_n) begin
      held <= 1'b0;
      flush_after <= 1'b0;
    end else begin
      if (flush_after) begin
        check(bus_valid == '0 && hold == '0, $sformatf(
              "valid %b and hold %b in the clock after a flush", bus_valid, hold));
        flush_cleared++;
      end
      flush_after <= core_flush;
      if (held) begin
        check(bus_valid[CORE_ROWS] && bus_word[CORE_ROWS] == held_word,
              "column output changed or dropped valid before it was taken");
      end
      held      <= bus_valid[CORE_ROWS] && !col_ready;
      held_word <= bus_word[CORE_ROWS];
      if (bus_valid[CORE_ROWS] && col_ready) begin
        col_word_t word;
        word = bus_word[CORE_ROWS];
        words_seen++;
        if (expected.size() == 0) begin
          fail($sformatf("unexpected word %p", word));
        end else begin
          check(word == expected[0], $sformatf("column word %p, expected %p", word, expected[0]));
          void'(expected.pop_front());
        end
        if (word.token) begin
          tokens_seen++;
          in_flight--;
          free_tags.push_back(word.tag);
        end else begin
          stale_seen_out += word.stale;
          if (throughput_phase && last_record_at[word.core_row] == clock_count - 1) begin
            back_to_back++;
          end
          last_record_at[word.core_row] = clock_count;
        end
      end
      if (core_flush) begin
        apply_flush();
        held <= 1'b0;
      end
    end
  end

  // Reads of entries whose records a flush dropped, once the edge is settled.
  always @(negedge clk) begin
    if (rst_n && core_rst_n && flush_after) begin
      released_offset = longint'(released) - longint'(words_seen - tokens_seen);
    end
  end

  // TOKEN TIMING AND SERVICE ORDER
  int unsigned head_tokens = 0;

  always @(posedge clk) begin
    if (rst_n && core_rst_n) begin
      if (bus_valid[0]) begin
        longint since;
        since = clock_count - broadcast_at[bus_word[0].tag];
        check(since >= TOKEN_DELAY, $sformatf(
              "token %0d offered %0d clocks after its broadcast", bus_word[0].tag, since));
        head_tokens += bus_ready[0];
      end
      for (int row = 0; row < CORE_ROWS; row++) begin
        if (token_take[row] && !core_flush) begin
          absorbed[row].push_back(token_tag[row]);
        end
      end
    end
  end

  // READY AND HAND-OVER
  // The ready of every stage is checked against the bench's own count of the
  // words in it and its own record of the held token.
  handover_t handover[CORE_ROWS];
  stage_t    stage   [CORE_ROWS];

  always @(posedge clk) begin
    if (!rst_n || !core_rst_n) begin
      foreach (handover[row]) begin
        handover[row].holds   = 1'b0;
        handover[row].waiting = 1'b0;
        handover[row].blocked = 0;
        stage[row].words      = 0;
      end
    end else begin
      for (int row = 0; row < CORE_ROWS; row++) begin
        bit room;
        room = stage[row].words < 2;
        check(hold[row] == handover[row].holds, $sformatf(
              "core %0d hold %b, the model %b", row, hold[row], handover[row].holds));
        stage[row] = stage_step(
          stage[row],
          row,
          handover[row].holds,
          bus_valid[row],
          bus_word[row].token,
          bus_ready[row],
          own_valid[row],
          own_ready[row],
          bus_valid[row+1],
          bus_ready[row+1],
          core_flush
        );
        handover[row] = handover_step(
          handover[row],
          row,
          bus_valid[row] && bus_word[row].token,
          token_take[row],
          own_valid[row] && own_ready[row] && own_word[row].token,
          room,
          core_flush
        );
      end
    end
  end

  function automatic bit stages_full();
    foreach (stage[row]) begin
      if (stage[row].words != 2) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Every offer, nothing, a record or a token, met both values of the ready.
  function automatic bit ready_covered();
    for (int offer = 0; offer < 3; offer++) begin
      for (int ready = 0; ready < 2; ready++) begin
        int unsigned total;
        total = 0;
        foreach (stage[row]) total += stage[row].seen[offer][ready];
        if (total == 0) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic int unsigned handovers_total();
    int unsigned total;
    total = 0;
    foreach (handover[row]) total += handover[row].handovers;
    return total;
  endfunction

  // UPSET INJECTION
  // One copy of a core's token state, read strobe or head pointers is flipped
  // in mid-traffic. The voter must hide it and report one correction.
  int unsigned upsets = 0;
  int unsigned corrections = 0;

  always @(posedge clk) begin
    if (rst_n && core_rst_n) begin
      corrections += head_seu + $countones(core_seu);
    end
  end

  // Bit positions in the token state of a core and in the head state
  localparam int unsigned CORE_DONE = 0;
  localparam int unsigned CORE_TAG = REGIONS;
  localparam int unsigned CORE_HOLD = REGIONS + TAG_W;
  localparam int unsigned HEAD_POINTER_W = $clog2(NUM_TAGS) + 1;
  localparam int unsigned HEAD_LINE_BIT = 4;  // a bit of the delay line
  localparam int unsigned HEAD_READ = TOKEN_DELAY - 1;
  localparam int unsigned HEAD_MATURE = HEAD_READ + HEAD_POINTER_W;
  localparam int unsigned HEAD_WRITE_LAP = HEAD_READ + 3 * HEAD_POINTER_W - 1;

  task automatic upset_core(int unsigned row, int unsigned bit_index);
    @(negedge clk);
    case (row)
      0:
      g_row[0].u_readout.u_state.u_copy_b.value_q[bit_index] =
          !g_row[0].u_readout.u_state.u_copy_b.value_q[bit_index];
      1:
      g_row[1].u_readout.u_state.u_copy_a.value_q[bit_index] =
          !g_row[1].u_readout.u_state.u_copy_a.value_q[bit_index];
      default:
      g_row[2].u_readout.u_state.u_copy_c.value_q[bit_index] =
          !g_row[2].u_readout.u_state.u_copy_c.value_q[bit_index];
    endcase
    upsets++;
  endtask

  // The copy is cleared while the strobe is set, so a voter that failed would
  // leave the entry tagged.
  task automatic upset_read();
    int unsigned waited;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (read[0] == '0 && read[1] == '0 && read[2] == '0 && waited < 20000);
    check(read[0] != '0 || read[1] != '0 || read[2] != '0,
          "no core read a region for the read strobe upset");
    if (read[0] != '0) begin
      g_row[0].u_readout.u_read.u_copy_a.value_q =
          g_row[0].u_readout.u_read.u_copy_a.value_q & ~read[0];
      upsets++;
    end else if (read[1] != '0) begin
      g_row[1].u_readout.u_read.u_copy_b.value_q =
          g_row[1].u_readout.u_read.u_copy_b.value_q & ~read[1];
      upsets++;
    end else if (read[2] != '0) begin
      g_row[2].u_readout.u_read.u_copy_c.value_q =
          g_row[2].u_readout.u_read.u_copy_c.value_q & ~read[2];
      upsets++;
    end
  endtask

  task automatic upset_head(int unsigned bit_index);
    @(negedge clk);
    u_head.u_state.u_copy_a.value_q[bit_index] = !u_head.u_state.u_copy_a.value_q[bit_index];
    upsets++;
  endtask

  // BACK-TO-BACK TOKENS
  // The first token waits at the core on a late record, so the second one
  // arrives while the first is held. A flush may come while it waits.
  int unsigned directed_handovers = 0;

  task automatic tokens_back_to_back(int unsigned row, bit records_behind, bit flush_between);
    int unsigned first;
    int unsigned second;
    int unsigned none             [$];
    ready_e      none_kinds       [$];
    int unsigned handovers_before;
    int unsigned total_before;
    int unsigned waited;

    handovers_before = handover[row].handovers;
    total_before = handovers_total();
    wait_tag_and_crossing(first);
    broadcast_directed(first, row, '{5}, '{READY_LATE});
    repeat (PHASES - 2) @(negedge clk);
    wait_tag_and_crossing(second);
    if (records_behind) begin
      broadcast_directed(second, row, '{1, 8}, '{READY_EARLY, READY_EARLY});
    end else begin
      broadcast_directed(second, row, none, none_kinds);
    end

    waited = 0;
    while (!handover[row].waiting && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
    check(handover[row].waiting && hold[row] && read_tag[row] == TAG_W'(first), $sformatf(
          "token %0d did not wait at core %0d behind token %0d", second, row, first));

    if (flush_between) begin
      flush_column();
      expect_quiet(300);
      check(handover[row].handovers == handovers_before, $sformatf(
            "core %0d took a token after the flush that dropped both", row));
    end else begin
      drain(4000);
      check(
          handover[row].handovers == handovers_before + 1 && handovers_total() == total_before + 1,
          $sformatf(
          "core %0d made %0d hand-overs and the column %0d, expected one at the core",
          row,
          handover[row].handovers - handovers_before,
          handovers_total() - total_before
          ));
      directed_handovers++;
    end
  endtask

  // HAND-OVER INTO A FULL STAGE
  // The core holds the first token on a late record while the second token
  // waits at it. The late record and the first token fill the core's stage,
  // because the column below it stands still, so the second token is taken
  // only in the first clock after the leave with room in the stage. With
  // below_held a lower core holds an earlier token, otherwise the core is the
  // last one and the column output stops. With above_second the core above
  // has a record of the second tag instead, which waits at the holding core
  // ahead of the second token, and the token then waits at the free core for
  // room alone.
  int unsigned full_stage_cases = 0;

  task automatic handover_full_stage(int unsigned row, bit below_held, bit above_second);
    int unsigned zero;
    int unsigned first;
    int unsigned second;
    int unsigned rows            [$];
    int unsigned regions         [$];
    ready_e      kinds           [$];
    longint      issue;
    longint      late_at;
    int unsigned handovers_before;
    int unsigned late_before;
    int unsigned room_before;
    int unsigned waited;

    handovers_before = handover[row].handovers;
    late_before = handover[row].late;
    room_before = handover[row].room_waits;
    ready_period = 0;
    ready_percent = 100;

    // An earlier tag held by the core below, with records of the core above
    if (below_held) begin
      wait_tag_and_crossing(zero);
      broadcast_rows(zero, '{row - 1, row - 1, row + 1, row + 1}, '{4, 10, 1, 14},
                     '{READY_EARLY, READY_EARLY, READY_EARLY, READY_LATE}, 28 * PHASES, issue);
      repeat (PHASES - 2) @(negedge clk);
    end

    // First tag: records of the core above, early ones and a late one of the core
    wait_tag_and_crossing(first);
    if (below_held) begin
      broadcast_rows(first, '{row}, '{12}, '{READY_LATE}, 20 * PHASES, issue);
    end else begin
      broadcast_rows(first, '{row - 1, row - 1, row, row, row}, '{2, 9, 0, 5, 12},
                     '{READY_EARLY, READY_EARLY, READY_EARLY, READY_EARLY, READY_LATE},
                     20 * PHASES, issue);
    end
    late_at = issue + 20 * PHASES;
    repeat (PHASES - 2) @(negedge clk);

    // Second tag: records of the core and of the one below, after the hand-over
    wait_tag_and_crossing(second);
    rows = '{row, row};
    regions = '{3, 7};
    kinds = '{READY_EARLY, READY_EARLY};
    if (row + 1 < CORE_ROWS) begin
      rows.push_back(row + 1);
      regions.push_back(5);
      kinds.push_back(READY_EARLY);
    end
    if (above_second) begin
      rows.push_back(row - 1);
      regions.push_back(6);
      kinds.push_back(READY_EARLY);
    end
    broadcast_rows(second, rows, regions, kinds, 0, issue);

    // The second token, or the record ahead of it, waits at the holding core.
    waited = 0;
    while (!(hold[row] && bus_valid[row] && (above_second ? !bus_word[row].token :
             handover[row].waiting)) && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
    check(hold[row] && read_tag[row] == TAG_W'(first) && bus_valid[row] &&
          bus_word[row].tag == TAG_W'(second), $sformatf(
          "no word of tag %0d waited at core %0d behind token %0d", second, row, first));
    check(!below_held || hold[row+1], $sformatf(
          "core %0d does not hold an earlier token below core %0d", row + 1, row));

    // The column below stops before the late record, then the stage fills.
    while (clock_count < late_at - 20) @(negedge clk);
    check(hold[row] && stage[row].words == 0, $sformatf(
          "core %0d stage holds %0d words before its late record", row, stage[row].words));
    if (!below_held) begin
      ready_percent = 0;
    end
    waited = 0;
    while (hold[row] && waited < 400) begin
      @(negedge clk);
      waited++;
    end
    repeat (8) @(negedge clk);
    check(!hold[row] && stage[row].words == 2 && (!below_held || hold[row+1]), $sformatf(
          "core %0d hold %b with %0d words in its stage after its token left",
          row,
          hold[row],
          stage[row].words
          ));
    if (above_second) begin
      check(bus_valid[row] && !bus_word[row].token && !bus_ready[row], $sformatf(
            "the record of core %0d does not wait at core %0d for room", row - 1, row));
    end else begin
      check(handover[row].waiting && handover[row].blocked >= 4, $sformatf(
            "token %0d is not waiting at core %0d for room, %0d clocks blocked",
            second,
            row,
            handover[row].blocked
            ));
    end

    // With the record of the core above, one ready clock in four keeps the
    // stage full when the second token arrives.
    ready_percent = 100;
    if (above_second) begin
      ready_period = 4;
      ready_step   = 0;
    end
    drain(4000);
    ready_period = 0;

    if (above_second) begin
      check(handover[row].room_waits > room_before && handover[row].handovers == handovers_before,
            $sformatf(
            "core %0d: %0d clocks of token %0d waiting for room alone and %0d hand-overs",
            row,
            handover[row].room_waits - room_before,
            second,
            handover[row].handovers - handovers_before
            ));
    end else begin
      check(handover[row].handovers == handovers_before + 1 &&
                handover[row].late == late_before + 1, $sformatf(
            "core %0d made %0d hand-overs, %0d of them late, expected one late",
            row,
            handover[row].handovers - handovers_before,
            handover[row].late - late_before
            ));
    end
    full_stage_cases++;
  endtask

  // STIMULUS
  // A nonzero ready_period replaces the random column ready by one ready
  // clock in every ready_period clocks.
  int unsigned ready_percent = 100;
  int unsigned ready_period = 0;
  int unsigned ready_step = 0;

  always @(negedge clk) begin
    if (ready_period != 0) begin
      col_ready  = ready_step == 0;
      ready_step = (ready_step + 1) % ready_period;
    end else begin
      col_ready = ($urandom_range(0, 99) < ready_percent);
    end
  end

  task automatic wait_tag_and_crossing(output int unsigned tag);
    while (free_tags.size() == 0) begin
      @(negedge clk);
    end
    tag = free_tags.pop_front();
  endtask

  task automatic drain(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while ((expected.size() != 0 || scheduled.size() != 0) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(expected.size() == 0, $sformatf("%0d words never left the column", expected.size()));
  endtask

  task automatic reset_model();
    for (int row = 0; row < CORE_ROWS; row++) begin
      for (int region = 0; region < REGIONS; region++) begin
        for (int slot = 0; slot < NUM_TAGS; slot++) begin
          entry[row][region][slot].used = 1'b0;
        end
      end
      absorbed[row].delete();
      wait_region[row] = -2;
      last_record_at[row] = -10;
    end
    scheduled.delete();
    expected.delete();
    broadcast_order.delete();
    free_tags.delete();
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      free_tags.push_back(tag);
    end
    in_flight = 0;
    released = 0;
    released_offset = 0;
    words_seen = 0;
    tokens_seen = 0;
  endtask

  task automatic check_service();
    for (int row = 0; row < CORE_ROWS; row++) begin
      check_token_order(row, absorbed[row], broadcast_order);
    end
  endtask

  // The tap carries the flush for one clock, so the head and the cores act on
  // it in the next one.
  task automatic flush_column();
    @(negedge clk);
    tap_flush = 1'b1;
    @(negedge clk);
    tap_flush = 1'b0;
  endtask

  task automatic random_traffic(int unsigned events, int unsigned density, int unsigned late,
                                int unsigned stuck, int unsigned max_gap,
                                int unsigned flush_percent = 0);
    for (int unsigned event_index = 0; event_index < events; event_index++) begin
      int unsigned tag;
      wait_tag_and_crossing(tag);
      broadcast(tag, density, late, stuck);
      // At most one trigger per crossing: the pulse took two clocks of the eight.
      repeat (PHASES - 2 + PHASES * $urandom_range(0, max_gap)) @(negedge clk);
      if ($urandom_range(0, 99) < flush_percent) begin
        repeat ($urandom_range(0, 40)) @(negedge clk);
        flush_column();
      end
    end
  endtask

  task automatic expect_quiet(int unsigned clocks);
    int unsigned words_before;
    // A word may still move on the edge that ends the flush clock.
    @(negedge clk);
    words_before = words_seen;
    repeat (clocks) @(negedge clk);
    check(words_seen == words_before && bus_valid == '0 && hold == '0, $sformatf(
          "%0d words after a flush that emptied the column", words_seen - words_before));
  endtask

  task automatic check_entries();
    check(
        released - released_offset == words_seen - tokens_seen, $sformatf(
        "%0d entries released for %0d records", released - released_offset, words_seen - tokens_seen
        ));
    for (int row = 0; row < CORE_ROWS; row++) begin
      for (int region = 0; region < REGIONS; region++) begin
        for (int slot = 0; slot < NUM_TAGS; slot++) begin
          check(!entry[row][region][slot].used, $sformatf(
                "entry left in core %0d region %0d", row, region));
        end
      end
    end
  endtask

  task automatic display_ready();
    int unsigned late;
    int unsigned room_waits;
    late = 0;
    room_waits = 0;
    foreach (handover[row]) begin
      late += handover[row].late;
      room_waits += handover[row].room_waits;
    end
    $display("ready: %0d hand-overs late for room, %0d clocks of tokens waiting for room alone",
             late, room_waits);
    for (int offer = 0; offer < 3; offer++) begin
      int unsigned low;
      int unsigned high;
      string       offered;
      low = 0;
      high = 0;
      case (offer)
        0: offered = "nothing";
        1: offered = "a record";
        default: offered = "a token";
      endcase
      foreach (stage[row]) begin
        low += stage[row].seen[offer][0];
        high += stage[row].seen[offer][1];
      end
      $display("  %s offered: ready low %0d, high %0d clocks", offered, low, high);
    end
  endtask

  // Only the hand-overs into a full stage, in the last core and in a middle
  // one, then random traffic with back-pressure.
  task automatic run_handover();
    handover_full_stage(CORE_ROWS - 1, 1'b0, 1'b0);
    handover_full_stage(CORE_ROWS - 1, 1'b0, 1'b1);
    handover_full_stage(2, 1'b1, 1'b0);
    handover_full_stage(CORE_ROWS - 2, 1'b1, 1'b0);
    check_service();

    ready_percent = 50;
    random_traffic(EVENTS / 4, 8, 15, 0, 1);
    ready_percent = 100;
    drain(40000);
    check_service();
    check_entries();

    display_ready();
    finish_test($sformatf("column_handover: %0d words, %0d tokens, %0d full-stage cases",
                          words_seen, tokens_seen, full_stage_cases),
                full_stage_cases == 4 && tokens_seen != 0 && ready_covered());
  endtask

  initial begin
    int unsigned tag;
    int unsigned stale_before;

    reset_model();
    release_reset(RESET_CLOCKS + 2);
    repeat (4) @(negedge clk);

    if ($test$plusargs("handover")) begin
      run_handover();
    end

    // Tokens only, at the full trigger rate, with every tag in flight.
    ready_percent = 100;
    random_traffic(3 * NUM_TAGS, 0, 0, 0, 0);
    drain(4000);

    // Head queue filled to NUM_TAGS behind a stalled column.
    ready_percent = 0;
    for (int index = 0; index < NUM_TAGS; index++) begin
      wait_tag_and_crossing(tag);
      broadcast(tag, 4, 0, 0);
      repeat (PHASES - 2) @(negedge clk);
    end
    repeat (200) @(negedge clk);
    ready_percent = 100;
    drain(8000);

    // Region order inside a core: a long ToT in region 2 and a short one in region 9.
    wait_tag_and_crossing(tag);
    broadcast_directed(tag, 1, '{9, 2}, '{READY_EARLY, READY_LATE});
    drain(4000);
    wait_tag_and_crossing(tag);
    broadcast_directed(tag, CORE_ROWS - 1, '{15, 9, 2, 0},
                       '{READY_EARLY, READY_EARLY, READY_LATE, READY_EARLY});
    drain(4000);

    // Throughput: one core with every region readable, column never stalled.
    throughput_phase = 1'b1;
    back_to_back = 0;
    wait_tag_and_crossing(tag);
    broadcast_directed(tag, 2, '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15},
                       '{
                           READY_EARLY,
                           READY_EARLY,
                           READY_EARLY,
                           READY_EARLY,
                           READY_EARLY,
                           READY_EARLY,
                           READY_EARLY,
                           READY_EARLY,
                           READY_EARLY,
                           READY_EARLY,
                           READY_EARLY,
                           READY_EARLY,
                           READY_EARLY,
                           READY_EARLY,
                           READY_EARLY,
                           READY_EARLY
                       });
    drain(4000);
    check(back_to_back == REGIONS - 1, $sformatf(
          "records of one core left on %0d consecutive clocks, expected %0d",
          back_to_back,
          REGIONS - 1
          ));
    throughput_phase = 1'b0;

    // Stale path: stuck entries in several cores.
    stale_before = stale_seen_out;
    wait_tag_and_crossing(tag);
    broadcast_directed(tag, 0, '{3, 4}, '{READY_NEVER, READY_EARLY});
    wait_tag_and_crossing(tag);
    broadcast_directed(tag, CORE_ROWS - 1, '{0, 7}, '{READY_LATE, READY_NEVER});
    drain(40000);
    check(stale_seen_out == stale_before + 2, "stale records missing in the directed case");

    // Back-to-back tokens at a holding core
    tokens_back_to_back(2, 1'b0, 1'b0);
    tokens_back_to_back(2, 1'b1, 1'b0);
    tokens_back_to_back(0, 1'b1, 1'b0);
    tokens_back_to_back(3, 1'b1, 1'b1);
    tokens_back_to_back(3, 1'b0, 1'b0);
    tokens_back_to_back(CORE_ROWS - 1, 1'b1, 1'b1);
    tokens_back_to_back(CORE_ROWS - 1, 1'b1, 1'b0);
    check_service();

    // Random traffic with back-pressure and upsets.
    ready_percent = 70;
    fork
      random_traffic(EVENTS / 2, 6, 15, 0, 2);
      begin
        repeat (2000) @(negedge clk);
        upset_core(0, CORE_HOLD);
        repeat (1000) @(negedge clk);
        upset_head(HEAD_READ);
        repeat (1000) @(negedge clk);
        upset_core(1, CORE_TAG + 2);
        repeat (1000) @(negedge clk);
        upset_head(HEAD_MATURE + 1);
        repeat (1000) @(negedge clk);
        upset_core(2, CORE_DONE + 5);
        repeat (1000) @(negedge clk);
        upset_head(HEAD_WRITE_LAP);
        repeat (1000) @(negedge clk);
        upset_head(HEAD_LINE_BIT);
      end
      begin
        repeat (1500) @(negedge clk);
        upset_read();
      end
    join
    drain(40000);
    check_service();

    // Flush behind a stalled column: tokens queued in the head, stages full
    // and cores holding tokens. Nothing may come out afterwards. A core takes
    // a token only with room in its stage, so a column whose every stage
    // filled before a token arrived holds none.
    ready_percent = 0;
    for (int index = 0; index < NUM_TAGS; index++) begin
      wait_tag_and_crossing(tag);
      broadcast(tag, 6, 20, 0);
      repeat (PHASES - 2) @(negedge clk);
    end
    repeat (200) @(negedge clk);
    check(bus_valid[0] && bus_valid[CORE_ROWS] && (hold != '0 || stages_full()), $sformatf(
          "the stalled column did not fill before the flush, valid %b and hold %b",
          bus_valid,
          hold
          ));
    flush_column();
    ready_percent = 100;
    expect_quiet(300);
    random_traffic(2 * NUM_TAGS, 6, 10, 0, 1);
    drain(8000);
    check_service();

    // Flush while cores wait on entries that never become readable
    wait_tag_and_crossing(tag);
    broadcast_directed(tag, 0, '{3, 4}, '{READY_NEVER, READY_EARLY});
    wait_tag_and_crossing(tag);
    broadcast_directed(tag, CORE_ROWS - 1, '{1, 7}, '{READY_EARLY, READY_NEVER});
    repeat (TOKEN_DELAY + 40) @(negedge clk);
    check(hold[0] && read_active[0], "core 0 is not waiting on its stale entry at the flush");
    flush_column();
    expect_quiet(STALE_WAIT * PHASES + 100);

    // A trigger that meets the flush is dropped with everything before it
    wait_tag_and_crossing(tag);
    broadcast(tag, 10, 0, 0);
    wait_tag_and_crossing(tag);
    @(negedge clk);
    expected.push_back('{token: 1'b1, tag: TAG_W'(tag), default: '0});
    broadcast_at[tag] = clock_count + 1;
    broadcast_order.push_back(tag);
    tap_trig_valid = 1'b1;
    tap_trig_tag   = TAG_W'(tag);
    tap_flush      = 1'b1;
    @(negedge clk);
    tap_trig_valid = 1'b0;
    tap_flush      = 1'b0;
    expect_quiet(TOKEN_DELAY + 100);
    random_traffic(NUM_TAGS, 6, 10, 0, 1);
    drain(8000);
    check_service();

    // Random traffic with back-pressure and flushes at random points
    ready_percent = 60;
    random_traffic(EVENTS / 2, 8, 15, 1, 1, 6);
    ready_percent = 100;
    drain(40000);
    check_service();

    // Reset in mid-traffic, then traffic again from a clean start.
    fork
      random_traffic(20, 10, 10, 0, 1);
    join_none
    repeat (700) @(negedge clk);
    disable fork;
    rst_n = 1'b0;
    tap_trig_valid = 1'b0;
    repeat (3) @(negedge clk);
    reset_model();
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    ready_percent = 60;
    random_traffic(EVENTS / 2, 8, 10, 1, 1);
    drain(80000);
    check_service();

    check(corrections == upsets, $sformatf(
          "%0d corrections reported for %0d upsets", corrections, upsets));
    check_entries();

    display_ready();
    $display("flush: %0d flushes, %0d entries and %0d words dropped, met %0d queues, %0d holds,",
             flushes, flushed_entries, flushed_words, flush_met_queue, flush_met_hold);
    $display("  %0d stage words and %0d stalled outputs", flush_met_words, flush_met_stall);
    $display("reads: %0d strobes checked against the records", reads_checked);
    finish_test($sformatf(
                "column: %0d words, %0d tokens, %0d stale records (%0d timed), %0d upsets, %0d hand-overs (%0d directed)",
                words_seen,
                tokens_seen,
                stale_seen_out,
                stale_timed,
                upsets,
                handovers_total(),
                directed_handovers
                ),
                stale_timed != 0 && reads_checked != 0 && tokens_seen != 0 && flushes > 10 && flush_cleared == flushes &&
                    directed_handovers == 5 && ready_covered() &&
                    flushed_entries != 0 && flushed_words != 0 && flush_met_queue != 0 &&
                    flush_met_hold != 0 && flush_met_words != 0 && flush_met_stall != 0);
  end

endmodule
