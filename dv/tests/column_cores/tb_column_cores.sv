// Full core column with its regions against a model of hits, readout order, loss, hit-OR and pixel configuration.
`timescale 1ns / 1ps

module tb_column_cores;
  import omr_pkg::*;

  parameter int unsigned CORE_ROWS = 3;
  parameter int unsigned SPAN = 2;
  parameter int unsigned NUM_TAGS = 8;
  parameter int unsigned BUFFER_DEPTH = 4;
  parameter int unsigned CROSSINGS = 1200;  // per random phase

  localparam int unsigned ROW_HOPS = (CORE_ROWS + SPAN - 1) / SPAN;
  localparam int unsigned LATENCY = ROW_HOPS + 1;  // column foot to the regions, in clocks
  localparam int unsigned PIXEL_ROWS = CORE_ROWS * CORE_SIZE;
  localparam int unsigned PIXEL_COLS = CORE_SIZE;
  localparam int unsigned ROW_BASE = 0;
  localparam int unsigned REGIONS = REGIONS_PER_CORE;
  localparam int unsigned PIXELS = PIXELS_PER_REGION;
  localparam longint ORIGIN = 40;  // clock edge that samples crossing 0
  localparam int unsigned WATCHDOG = 150_000;
  localparam int unsigned RESET_CLOCKS = 10;

  `include "column_bench.svh"

  // DESIGN UNDER TEST
  bcast_t                                        bcast;
  logic          [PIXEL_ROWS-1:0][CORE_SIZE-1:0] discriminator;
  pixel_analog_t [PIXEL_ROWS-1:0][CORE_SIZE-1:0] pixel_analog;
  hit_or_t                                       hit_or;
  logic                                          col_valid;
  col_word_t                                     col_word;
  logic                                          col_ready;
  logic          [    LOSS_W-1:0]                col_lost;
  pixcfg_rsp_t                                   pixcfg_rsp;
  logic                                          seu;

  omr_column #(
      .CORE_ROWS   (CORE_ROWS),
      .BUFFER_DEPTH(BUFFER_DEPTH),
      .NUM_TAGS    (NUM_TAGS),
      .SPAN        (SPAN)
  ) u_column (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .bcast_i        (bcast),
      .discriminator_i(discriminator),
      .pixel_analog_o (pixel_analog),
      .hit_or_o       (hit_or),
      .col_valid_o    (col_valid),
      .col_word_o     (col_word),
      .col_ready_i    (col_ready),
      .col_lost_o     (col_lost),
      .pixcfg_rsp_o   (pixcfg_rsp),
      .seu_o          (seu)
  );

  `include "pixel_bench.svh"

  // MODEL STATE
  bit sample_before[PIXEL_ROWS][PIXEL_COLS];

  logic [PIXELS-1:0] hit_map[HISTORY][CORE_ROWS][REGIONS];
  tot_t hit_tot[HISTORY][CORE_ROWS][REGIONS];
  int occupancy[CORE_ROWS][REGIONS];

  col_word_t expected[$];
  longint target_of[MAX_TAGS];  // crossing of each tag in flight
  int unsigned broadcast_order[$];
  int unsigned lost_expected = 0;
  int unsigned lost_seen = 0;

  // Traffic knobs
  int unsigned density = 0;  // percent of regions with a new pulse per crossing
  bit random_pulses = 1'b0;

  // TRIGGERS
  function automatic void issue_trigger(longint at, longint target, int unsigned tag);
    int unsigned slot;
    slot = target % HISTORY;
    triggered[slot] = 1'b1;
    target_of[tag] = target;
    for (int row = 0; row < CORE_ROWS; row++) begin
      for (int region = 0; region < REGIONS; region++) begin
        if (hit_map[slot][row][region] != '0) begin
          col_word_t word;
          word = '0;
          word.tag = TAG_W'(tag);
          word.core_row = ROW_W'(row);
          word.region = REGION_W'(region);
          word.hit_map = hit_map[slot][row][region];
          word.tot = hit_tot[slot][row][region];
          expected.push_back(word);
        end
      end
    end
    expected.push_back('{token: 1'b1, tag: TAG_W'(tag), default: '0});
    broadcast_order.push_back(tag);
    trigger_queue.push_back('{crossing: at, stamp: STAMP_W'(target), tag: tag});
  endfunction

  // CROSSING PLAN
  // Called while the previous crossing is being sampled, so that the
  // discriminator changes early in the crossing.
  function automatic void plan_crossing(longint x);
    int unsigned slot;
    longint      gone;

    slot = x % HISTORY;
    triggered[slot] = 1'b0;
    for (int row = 0; row < CORE_ROWS; row++) begin
      for (int region = 0; region < REGIONS; region++) begin
        hit_map[slot][row][region] = '0;
        hit_tot[slot][row][region] = '0;
      end
    end

    // Entries of an untriggered crossing leave by expiry. The model frees
    // them one crossing late, which only makes it more careful.
    gone = x - EXPIRY - 1;
    if (gone > 0 && !triggered[gone%HISTORY]) begin
      for (int row = 0; row < CORE_ROWS; row++) begin
        for (int region = 0; region < REGIONS; region++) begin
          if (hit_map[gone%HISTORY][row][region] != '0) begin
            occupancy[row][region]--;
          end
        end
      end
    end

    for (int row = 0; row < PIXEL_ROWS; row++) begin
      for (int col = 0; col < CORE_SIZE; col++) begin
        sample_before[row][col] = sample_now[row][col];
      end
    end

    start_forced(x);

    // Random pulses, only where the region keeps two free entries
    if (random_pulses) begin
      for (int row = 0; row < CORE_ROWS; row++) begin
        for (int region = 0; region < REGIONS; region++) begin
          if ($urandom_range(
                  0, 99
              ) < density && occupancy[row][region] <= int'(BUFFER_DEPTH) - 2) begin
            pulse_region(CORE_SIZE * row + 2 * (region / 4), 2 * (region % 4), 10);
          end
        end
      end
    end

    // Samples, leading edges and entries
    for (int row = 0; row < PIXEL_ROWS; row++) begin
      for (int col = 0; col < CORE_SIZE; col++) begin
        bit starting;
        starting = remaining[row][col] != 0 && !sample_before[row][col];
        sample_now[row][col] = remaining[row][col] != 0;
        if (remaining[row][col] != 0) begin
          remaining[row][col]--;
        end
        if (starting && cfg[row][col].enable) begin
          int unsigned core;
          int unsigned region;
          int unsigned pixel;
          core = row / CORE_SIZE;
          region = region_of(row, col);
          pixel = pixel_of(row, col);
          hit_map[slot][core][region][pixel] = 1'b1;
          hit_tot[slot][core][region][pixel] = pending_code[row][col];
        end
      end
    end

    loss_expected[slot] = 1'b0;
    for (int row = 0; row < CORE_ROWS; row++) begin
      for (int region = 0; region < REGIONS; region++) begin
        if (hit_map[slot][row][region] != '0) begin
          if (occupancy[row][region] >= int'(BUFFER_DEPTH)) begin
            lost_expected += $countones(hit_map[slot][row][region]);
            loss_expected[slot] = 1'b1;
            hit_map[slot][row][region] = '0;
            hit_tot[slot][row][region] = '0;
          end else begin
            occupancy[row][region]++;
          end
        end
      end
    end

    hit_or_expected[slot] = hit_or_groups();

    maybe_trigger(x);
    planned_crossing = x;
  endfunction

  // STIMULUS DRIVER
  always @(negedge clk) begin
    longint   next;
    trigger_t sent;

    next = clock_count;
    bcast = '0;
    bcast.tot_limit = tot_limit;
    col_ready = ($urandom_range(0, 99) < ready_percent);

    void'(crossing_fields(bcast, next, sent));

    if (next >= ORIGIN && (next - ORIGIN) % PHASES == 2) begin
      longint x;
      x = (next - ORIGIN) / PHASES + 1;
      plan_crossing(x);
      drive_discriminator();
    end

    add_command(bcast, next);
  end

  // COLUMN OUTPUT
  int unsigned words_seen = 0;
  int unsigned tokens_seen = 0;
  longint record_seen_at[CORE_ROWS][REGIONS];

  // FLUSH MODEL
  // On the edge that ends A every triggered entry goes, so every expected
  // word goes with it, and its tag returns to the pool. Untriggered entries
  // stay and may be triggered later.
  int unsigned absorbed[CORE_ROWS][$];
  longint flush_crossing = -1;  // crossing of the latest flush at the regions
  int unsigned flushed_words = 0;
  int unsigned kept_records = 0;  // records of crossings before a flush, read after it
  int unsigned flush_met_hold = 0;
  int unsigned flush_met_words = 0;
  int unsigned flush_met_stall = 0;
  int unsigned flush_cleared = 0;
  bit flush_after = 1'b0;

  function automatic bit core_holds(int unsigned row);
    case (row)
      0: return u_column.g_core[0].u_core.u_readout.hold_o;
      1: return u_column.g_core[1].u_core.u_readout.hold_o;
      default: return u_column.g_core[CORE_ROWS-1].u_core.u_readout.hold_o;
    endcase
  endfunction

  function automatic void apply_flush();
    for (int row = 0; row < CORE_ROWS; row++) begin
      check(absorbed[row].size() <= broadcast_order.size(), $sformatf(
            "core %0d took more tokens than were broadcast before a flush", row));
      foreach (absorbed[row][index]) begin
        if (index < broadcast_order.size()) begin
          check(absorbed[row][index] == broadcast_order[index], $sformatf(
                "core %0d took token %0d as number %0d before a flush, expected %0d",
                row,
                absorbed[row][index],
                index,
                broadcast_order[index]
                ));
        end
      end
      absorbed[row].delete();
      flush_met_hold += core_holds(row);
    end
    broadcast_order.delete();
    foreach (expected[index]) begin
      if (expected[index].token) begin
        free_tags.push_back(expected[index].tag);
      end else begin
        occupancy[expected[index].core_row][expected[index].region]--;
        flushed_words++;
      end
    end
    flush_met_words += expected.size() != 0;
    flush_met_stall += col_valid && !col_ready;
    expected.delete();
    flush_crossing = (clock_count - ORIGIN) / PHASES;
  endfunction

  always @(posedge clk) begin
    if (rst_n && flush_after) begin
      check(!col_valid && !core_holds(0) && !core_holds(1) && !core_holds(CORE_ROWS - 1),
            "column valid or a held token in the clock after a flush");
      flush_cleared++;
    end
    flush_after <= rst_n && clock_count == flush_edge;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      lost_seen += col_lost;
      if (col_valid && col_ready) begin
        words_seen++;
        if (expected.size() == 0) begin
          fail($sformatf("unexpected column word %p", col_word));
        end else begin
          check(col_word == expected[0], $sformatf(
                "column word %p, expected %p", col_word, expected[0]));
          void'(expected.pop_front());
        end
        if (col_word.token) begin
          tokens_seen++;
          free_tags.push_back(col_word.tag);
        end else if (col_word.core_row < CORE_ROWS) begin
          occupancy[col_word.core_row][col_word.region]--;
          record_seen_at[col_word.core_row][col_word.region] = clock_count;
          kept_records += target_of[col_word.tag] < flush_crossing;
        end
      end
      if (clock_count == flush_edge) begin
        apply_flush();
      end
    end
  end

  // HIT-OR
  // Just before the edge that samples crossing x+1 the column shows crossing x,
  // with the loss bit of crossing x-1.
  int unsigned hit_or_checked = 0;
  int unsigned loss_high = 0;

  always @(posedge clk) begin
    if (rst_n && clock_count >= ORIGIN + 2 * PHASES && (clock_count - ORIGIN) % PHASES == 0) begin
      longint x;
      x = (clock_count - ORIGIN) / PHASES - 1;
      if (x >= 1 && x <= planned_crossing) begin
        check(hit_or.group == hit_or_expected[x%HISTORY], $sformatf(
              "column hit-OR %b in crossing %0d, expected %b",
              hit_or.group,
              x,
              hit_or_expected[x%HISTORY]
              ));
        check(hit_or.lost == loss_expected[(x-1)%HISTORY], $sformatf(
              "column loss bit %b with crossing %0d, expected %b from crossing %0d",
              hit_or.lost,
              x,
              loss_expected[(x-1)%HISTORY],
              x - 1
              ));
        hit_or_checked++;
        loss_high += loss_expected[(x-1)%HISTORY];
      end
    end
  end

  // SERVICE ORDER, READY, HAND-OVER AND TOKEN DELAY
  // A token taken on the edge of a flush is dropped by it. The ready of each
  // core is checked against the bench's count of the words in its stage.
  longint    head_push_at[ MAX_TAGS];
  handover_t handover    [CORE_ROWS];
  stage_t    stage       [CORE_ROWS];

  for (genvar row = 0; row < CORE_ROWS; row++) begin : g_probe
    always @(posedge clk) begin
      if (rst_n && u_column.g_core[row].u_core.u_readout.token_take_i && clock_count != flush_edge
          ) begin
        absorbed[row].push_back(u_column.g_core[row].u_core.u_readout.token_tag_i);
      end
      if (!u_column.g_core[row].u_core.u_readout.rst_ni) begin
        handover[row].holds   = 1'b0;
        handover[row].waiting = 1'b0;
        handover[row].blocked = 0;
        stage[row].words      = 0;
      end else begin
        bit room;
        room = stage[row].words < 2;
        check(u_column.g_core[row].u_core.u_readout.hold_o == handover[row].holds, $sformatf(
              "core %0d hold %b, the model %b",
              row,
              u_column.g_core[row].u_core.u_readout.hold_o,
              handover[row].holds
              ));
        stage[row] = stage_step(
          stage[row],
          row,
          handover[row].holds,
          u_column.g_core[row].u_core.up_valid_i,
          u_column.g_core[row].u_core.up_word_i.token,
          u_column.g_core[row].u_core.up_ready_o,
          u_column.g_core[row].u_core.u_readout.own_valid_o,
          u_column.g_core[row].u_core.u_readout.own_ready_i,
          u_column.g_core[row].u_core.down_valid_o,
          u_column.g_core[row].u_core.down_ready_i,
          u_column.g_core[row].u_core.u_readout.flush_i
        );
        handover[row] = handover_step(
          handover[row],
          row,
          u_column.g_core[row].u_core.up_valid_i && u_column.g_core[row].u_core.up_word_i.token,
          u_column.g_core[row].u_core.u_readout.token_take_i,
          u_column.g_core[row].u_core.u_readout.own_valid_o &&
                u_column.g_core[row].u_core.u_readout.own_ready_i &&
                u_column.g_core[row].u_core.u_readout.own_word_o.token,
          room,
          u_column.g_core[row].u_core.u_readout.flush_i
        );
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_column.u_head.trig_valid_q) begin
        head_push_at[u_column.u_head.trig_tag_q] = clock_count;
      end
      if (u_column.u_head.token_valid_o) begin
        check(clock_count - head_push_at[u_column.u_head.token_word_o.tag] >= longint'(TOKEN_DELAY),
              $sformatf(
              "token %0d offered %0d clocks after its broadcast reached the head",
              u_column.u_head.token_word_o.tag,
              clock_count - head_push_at[u_column.u_head.token_word_o.tag]
              ));
      end
    end
  end

  task automatic check_service();
    for (int row = 0; row < CORE_ROWS; row++) begin
      check_token_order(row, absorbed[row], broadcast_order);
    end
  endtask

  // UPSETS
  localparam int unsigned HEAD_INDEX_W = $clog2(NUM_TAGS);
  localparam int unsigned HEAD_LINE = TOKEN_DELAY - 1;
  localparam int unsigned HEAD_READ = HEAD_LINE;  // read index bit 0
  localparam int unsigned HEAD_MATURE = HEAD_LINE + HEAD_INDEX_W + 1;
  localparam int unsigned HEAD_WRITE_LAP = HEAD_LINE + 3 * (HEAD_INDEX_W + 1) - 1;
  localparam int unsigned CORE_DONE = 0;
  localparam int unsigned CORE_TAG = REGIONS;
  localparam int unsigned CORE_HOLD = REGIONS + TAG_W;

  task automatic upset_head(int unsigned position);
    @(negedge clk);
    u_column.u_head.u_state.u_copy_a.value_q[position] =
        !u_column.u_head.u_state.u_copy_a.value_q[position];
    upsets++;
  endtask

  task automatic upset_core(int unsigned row, int unsigned position);
    @(negedge clk);
    case (row)
      0:
      u_column.g_core[0].u_core.u_readout.u_state.u_copy_b.value_q[position] =
          !u_column.g_core[0].u_core.u_readout.u_state.u_copy_b.value_q[position];
      1:
      u_column.g_core[1].u_core.u_readout.u_state.u_copy_c.value_q[position] =
          !u_column.g_core[1].u_core.u_readout.u_state.u_copy_c.value_q[position];
      default:
      u_column.g_core[CORE_ROWS-1].u_core.u_readout.u_state.u_copy_a.value_q[position] =
          !u_column.g_core[CORE_ROWS-1].u_core.u_readout.u_state.u_copy_a.value_q[position];
    endcase
    upsets++;
  endtask

  // SEQUENCING
  task automatic drain(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while ((expected.size() != 0 || trigger_queue.size() != 0) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(expected.size() == 0, $sformatf("%0d column words never came out", expected.size()));
  endtask

  task automatic random_phase(int unsigned crossings, int unsigned hit_density,
                              int unsigned trigger_rate, int unsigned ready);
    density = hit_density;
    trigger_percent = trigger_rate;
    ready_percent = ready;
    random_pulses = 1'b1;
    wait_crossings(crossings);
    random_pulses   = 1'b0;
    trigger_percent = 0;
    wait_crossings(EXPIRY + 20);
    ready_percent = 100;
    drain(20_000);
  endtask

  initial begin
    longint      at;
    longint      x;
    int unsigned lost_before;
    int unsigned words_before;
    pixel_cfg_t  data;
    int unsigned handovers = 0;
    int unsigned late = 0;
    int unsigned ready_checked = 0;

    clear_model();
    for (int row = 0; row < CORE_ROWS; row++) begin
      for (int region = 0; region < REGIONS; region++) begin
        occupancy[row][region] = 0;
      end
    end
    bcast = '0;
    col_ready = 1'b1;

    release_reset(RESET_CLOCKS + 2);
    repeat (ORIGIN) @(negedge clk);

    // Reset configuration: every pixel enabled, nothing else set
    check_analog();
    at = clock_count + 2;
    for (int index = 0; index < 6; index++) begin
      int unsigned row;
      row = $urandom_range(0, PIXEL_ROWS - 1);
      pixcfg(at + (RESPONSE_LIMIT + 2) * index, PIXCFG_READ, row, $urandom_range(0, CORE_SIZE - 1),
             '1, '0, '0, '0);
    end
    wait_commands();

    // Configuration writes across rows, some followed by a read on the next
    // clock. Reads stay a response time apart, as the register file sends them.
    at = clock_count + 2;
    for (int index = 0; index < 60; index++) begin
      int unsigned row;
      row = $urandom_range(0, PIXEL_ROWS - 1);
      pixcfg(at, PIXCFG_WRITE, row, 0, '1, CORE_SIZE'($urandom), PIXEL_CFG_W'($urandom),
             pixel_cfg_t'($urandom));
      at += 1;
      if (index % 3 == 0) begin
        pixcfg(at, PIXCFG_READ, row, $urandom_range(0, CORE_SIZE - 1), '1, '0, '0, '0);
        at += RESPONSE_LIMIT + 2;
      end else begin
        at += $urandom_range(0, 2);
      end
    end
    wait_commands();
    check_analog();

    // Traffic configuration: most pixels enabled, a few disabled, hit-OR on a sample
    at = clock_count + 2;
    for (int row = 0; row < PIXEL_ROWS; row++) begin
      data = '0;
      data.enable = 1'b1;
      pixcfg(at, PIXCFG_WRITE, row, 0, '1, '1, '1, data);
      at++;
      data.enable = 1'b0;
      pixcfg(at, PIXCFG_WRITE, row, 0, '1,
             CORE_SIZE'($urandom) & CORE_SIZE'($urandom) & CORE_SIZE'($urandom),
             PIXEL_CFG_W'(1) << 9, data);
      at++;
      data.hit_or_en = 1'b1;
      pixcfg(at, PIXCFG_WRITE, row, 0, '1, CORE_SIZE'($urandom) & CORE_SIZE'($urandom),
             PIXEL_CFG_W'(1) << 11, data);
      at++;
    end
    wait_commands();
    check_analog();
    first_crossing  = crossing_now() + 2;

    // Tokens back to back: a trigger in every crossing and no hits
    trigger_percent = 100;
    wait_crossings(4 * NUM_TAGS);
    trigger_percent = 0;
    drain(4000);

    // Tags piled up behind a stalled column
    ready_percent = 0;
    trigger_percent = 100;
    density = 3;
    random_pulses = 1'b1;
    wait_crossings(3 * NUM_TAGS);
    random_pulses   = 1'b0;
    trigger_percent = 0;
    wait_crossings(4);
    ready_percent = 100;
    drain(8000);

    // Random traffic with back-pressure and upsets
    fork
      random_phase(CROSSINGS, 4, 40, 70);
      begin
        wait_crossings(100);
        upset_head(HEAD_READ);
        wait_crossings(50);
        upset_core(0, CORE_HOLD);
        wait_crossings(50);
        upset_head(HEAD_MATURE);
        wait_crossings(50);
        upset_core(1, CORE_TAG + 1);
        wait_crossings(50);
        upset_head(HEAD_WRITE_LAP);
        wait_crossings(50);
        upset_core(2, CORE_DONE + 3);
      end
    join
    check(lost_seen == 0, $sformatf("%0d hits lost in traffic that never fills a region", lost_seen
          ));

    // Flush behind a stalled column. Core 0 holds a token with a record in
    // every region, so the later tokens queue in the head.
    ready_percent = 0;
    x = planned_crossing + 3;
    for (int region = 0; region < REGIONS; region++) begin
      forced.push_back('{crossing: x, row: 2 * (region / 4), col: 2 * (region % 4), length: 2});
    end
    while (planned_crossing < x + 1) @(negedge clk);
    issue_trigger(x + 2, x, free_tags.pop_front());
    trigger_percent = 100;
    wait_crossings(NUM_TAGS);
    trigger_percent = 0;
    wait_crossings(4);
    check(col_valid && core_holds(0) && u_column.u_head.token_valid_o,
          "the column did not fill before the flush");
    flush_readout(0);
    ready_percent = 100;
    words_before  = words_seen;
    wait_crossings(4);
    check(words_seen == words_before, "words after the flush");

    // Traffic with a flush every few dozen crossings. Entries of crossings
    // not yet triggered stay through each flush and are triggered after it.
    fork
      random_phase(CROSSINGS / 2, 4, 40, 60);
      begin
        repeat (CROSSINGS / 80) begin
          wait_crossings($urandom_range(20, 60));
          flush_readout(3 * PHASES);
        end
      end
    join
    random_pulses = 1'b0;
    check_service();
    check(lost_seen == 0, $sformatf("%0d hits lost in traffic with flushes", lost_seen));

    // Every pixel enabled for the directed cases
    at = clock_count + 2;
    data = '0;
    data.enable = 1'b1;
    for (int row = 0; row < PIXEL_ROWS; row++) begin
      pixcfg(at + row, PIXCFG_WRITE, row, 0, '1, '1, PIXEL_CFG_W'(1) << 9, data);
    end
    wait_commands();
    check_analog();

    // Region order at short latency: a long pulse in region 2 and a short one
    // in region 9 of the same core, triggered one crossing later.
    x = planned_crossing + 3;
    forced.push_back('{crossing: x, row: CORE_SIZE * 1 + 0, col: 4, length: 14});  // region 2
    forced.push_back('{crossing: x, row: CORE_SIZE * 1 + 5, col: 3, length: 1});  // region 9
    forced.push_back('{crossing: x, row: CORE_SIZE * (CORE_ROWS - 1) + 0, col: 0, length: 2});
    while (planned_crossing < x + 1) @(negedge clk);
    issue_trigger(x + 2, x, free_tags.pop_front());
    drain(4000);
    check(record_seen_at[1][2] >= ORIGIN + PHASES * (x + 14), $sformatf(
          "region 2 left at clock %0d, before its pulse ended", record_seen_at[1][2]));
    check(record_seen_at[1][9] > record_seen_at[1][2], "region 9 left before region 2");

    // Buffer overflow in three cores at once: every crossing brings a leading
    // edge for twelve crossings, so the last four find the buffer full.
    wait_crossings(EXPIRY + 4);
    lost_before = lost_expected;
    x = planned_crossing + 3;
    for (int step = 0; step < BUFFER_DEPTH + 4; step++) begin
      for (int core = 0; core < CORE_ROWS; core += 2) begin
        if (step % 2 == 0) begin
          forced.push_back('{crossing: x + step, row: CORE_SIZE * core + 2, col: 2, length: 1});
        end else begin
          forced.push_back('{crossing: x + step, row: CORE_SIZE * core + 3, col: 2, length: 1});
          forced.push_back('{crossing: x + step, row: CORE_SIZE * core + 3, col: 3, length: 1});
        end
      end
    end
    while (planned_crossing < x + BUFFER_DEPTH + 6) @(negedge clk);
    wait_crossings(EXPIRY + 4);
    check(lost_expected > lost_before, "the overflow case lost nothing in the model");
    check(lost_seen == lost_expected, $sformatf(
          "%0d lost hits counted, expected %0d", lost_seen, lost_expected));

    // Traffic again after the overflow, with heavier back-pressure
    random_phase(CROSSINGS / 2, 6, 50, 40);
    check_service();
    check(lost_seen == lost_expected, $sformatf(
          "%0d lost hits counted, expected %0d", lost_seen, lost_expected));
    check(corrections == upsets, $sformatf(
          "%0d corrections reported for %0d upsets", corrections, upsets));
    check(responses.size() == 0, "configuration reads left unanswered");

    $display("flush: %0d flushes, %0d words dropped, %0d kept records, met %0d holds,", flushes,
             flushed_words, kept_records, flush_met_hold);
    $display("  %0d pending words and %0d stalled outputs", flush_met_words, flush_met_stall);
    foreach (handover[row]) begin
      handovers += handover[row].handovers;
      late += handover[row].late;
    end
    foreach (stage[row]) begin
      for (int offer = 0; offer < 3; offer++) begin
        ready_checked += stage[row].seen[offer][0] + stage[row].seen[offer][1];
      end
    end
    $display("hand-overs: %0d tokens taken after a held one left, %0d of them late for room",
             handovers, late);
    $display("ready: %0d clocks checked against the stage model", ready_checked);
    finish_test($sformatf(
                "column_cores: %0d words, %0d tokens, %0d reads, %0d hit-OR crossings, %0d lost",
                words_seen,
                tokens_seen,
                reads_checked,
                hit_or_checked,
                lost_seen
                ),
                tokens_seen != 0 && words_seen != tokens_seen && reads_checked != 0 &&
                    hit_or_checked != 0 && loss_high != 0 && flushes > 5 && flush_cleared == flushes &&
                    flushed_words != 0 && kept_records != 0 && flush_met_hold != 0 &&
                    flush_met_stall != 0 && handovers != 0 && ready_checked != 0);
  end

endmodule
