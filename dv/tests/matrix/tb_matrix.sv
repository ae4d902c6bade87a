// Pixel matrix at 64 x 64 against a model of the broadcast timing, configuration, hit-OR, loss and readout.
`timescale 1ns / 1ps

module tb_matrix;
  import omr_pkg::*;

  parameter int unsigned CORE_ROWS = 8;
  parameter int unsigned CORE_COLS = 8;
  parameter int unsigned BUFFER_DEPTH = 4;
  parameter int unsigned NUM_TAGS = 8;
  parameter int unsigned CROSSINGS = 400;  // random readout traffic
  parameter int unsigned READOUT_DENSITY = 3;  // per mille of regions with a pulse per crossing

  localparam int unsigned PIXEL_ROWS = CORE_ROWS * CORE_SIZE;
  localparam int unsigned PIXEL_COLS = CORE_COLS * CORE_SIZE;
  localparam int unsigned ROW_BASE = 0;
  localparam int unsigned LATENCY = BCAST_LATENCY;
  localparam int unsigned REGIONS = REGIONS_PER_CORE;
  localparam int unsigned PIXELS = PIXELS_PER_REGION;
  localparam longint ORIGIN = 64;  // clock edge that samples crossing 0
  localparam int unsigned WATCHDOG = 100_000;
  localparam int unsigned RESET_CLOCKS = 10;

  `include "column_bench.svh"

  // DESIGN UNDER TEST
  bcast_t                                            bcast;
  logic          [   PIXEL_ROWS-1:0][PIXEL_COLS-1:0] discriminator;
  pixel_analog_t [   PIXEL_ROWS-1:0][PIXEL_COLS-1:0] pixel_analog;
  logic          [HIT_OR_GROUPS-1:0]                 hit_or;
  logic          [    CORE_COLS-1:0]                 col_valid;
  col_word_t     [    CORE_COLS-1:0]                 col_word;
  logic          [    CORE_COLS-1:0]                 col_ready;
  logic          [    CORE_COLS-1:0][    LOSS_W-1:0] col_lost;
  logic                                              lost;
  pixcfg_rsp_t                                       pixcfg_rsp;
  logic                                              seu;

  omr_matrix #(
      .CORE_ROWS   (CORE_ROWS),
      .CORE_COLS   (CORE_COLS),
      .BUFFER_DEPTH(BUFFER_DEPTH),
      .NUM_TAGS    (NUM_TAGS)
  ) u_matrix (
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
      .lost_o         (lost),
      .pixcfg_rsp_o   (pixcfg_rsp),
      .seu_o          (seu)
  );

  `include "pixel_bench.svh"

  // MODEL STATE
  logic [PIXELS-1:0] hit_map[HISTORY][CORE_COLS][CORE_ROWS][REGIONS];
  tot_t hit_tot[HISTORY][CORE_COLS][CORE_ROWS][REGIONS];
  int occupancy[CORE_COLS][CORE_ROWS][REGIONS];

  col_word_t expected[CORE_COLS][$];
  int unsigned lost_expected[CORE_COLS];
  int unsigned lost_seen[CORE_COLS];

  // Traffic knobs
  int unsigned density = 0;  // per mille of regions with a new pulse per crossing
  int unsigned noise_percent = 0;  // discriminator noise for the hit-OR phase
  bit random_pulses = 1'b0;

  longint target_of[MAX_TAGS];  // crossing of each tag in flight

  function automatic void issue_trigger(longint at, longint target, int unsigned tag);
    int unsigned slot;
    slot = target % HISTORY;
    triggered[slot] = 1'b1;
    target_of[tag] = target;
    for (int column = 0; column < CORE_COLS; column++) begin
      for (int row = 0; row < CORE_ROWS; row++) begin
        for (int region = 0; region < REGIONS; region++) begin
          if (hit_map[slot][column][row][region] != '0) begin
            col_word_t word;
            word = '0;
            word.tag = TAG_W'(tag);
            word.core_row = ROW_W'(row);
            word.region = REGION_W'(region);
            word.hit_map = hit_map[slot][column][row][region];
            word.tot = hit_tot[slot][column][row][region];
            expected[column].push_back(word);
          end
        end
      end
      expected[column].push_back('{token: 1'b1, tag: TAG_W'(tag), default: '0});
    end
    trigger_queue.push_back('{crossing: at, stamp: STAMP_W'(target), tag: tag});
  endfunction

  // CROSSING PLAN
  function automatic void plan_crossing(longint x);
    int unsigned slot;
    longint      gone;
    bit          previous[PIXEL_ROWS][PIXEL_COLS];

    slot = x % HISTORY;
    triggered[slot] = 1'b0;
    gone = x - EXPIRY - 1;
    for (int column = 0; column < CORE_COLS; column++) begin
      for (int row = 0; row < CORE_ROWS; row++) begin
        for (int region = 0; region < REGIONS; region++) begin
          if (gone > 0 && !triggered[gone%HISTORY] &&
              hit_map[gone%HISTORY][column][row][region] != '0) begin
            occupancy[column][row][region]--;
          end
          hit_map[slot][column][row][region] = '0;
          hit_tot[slot][column][row][region] = '0;
        end
      end
    end

    previous = sample_now;
    start_forced(x);

    if (random_pulses) begin
      for (int column = 0; column < CORE_COLS; column++) begin
        for (int row = 0; row < CORE_ROWS; row++) begin
          for (int region = 0; region < REGIONS; region++) begin
            if ($urandom_range(
                    0, 999
                ) < density && occupancy[column][row][region] <= int'(BUFFER_DEPTH) - 2) begin
              pulse_region(CORE_SIZE * row + 2 * (region / 4),
                           CORE_SIZE * column + 2 * (region % 4), 4);
            end
          end
        end
      end
    end

    for (int row = 0; row < PIXEL_ROWS; row++) begin
      for (int col = 0; col < PIXEL_COLS; col++) begin
        bit starting;
        starting = remaining[row][col] != 0 && !previous[row][col];
        sample_now[row][col] = remaining[row][col] != 0;
        if (remaining[row][col] != 0) begin
          remaining[row][col]--;
        end
        // Noise only on pixels the regions ignore
        if (!cfg[row][col].enable && remaining[row][col] == 0 && $urandom_range(
                0, 99
            ) < noise_percent) begin
          sample_now[row][col] = 1'b1;
        end
        if (starting && cfg[row][col].enable) begin
          int unsigned column;
          column = col / CORE_SIZE;
          hit_map[slot][column][row/CORE_SIZE][region_of(row, col)][pixel_of(row, col)] = 1'b1;
          hit_tot[slot][column][row/CORE_SIZE][region_of(row, col)][pixel_of(row, col)] =
              pending_code[row][col];
        end
      end
    end
    hit_or_expected[slot] = hit_or_groups();
    loss_expected[slot]   = 1'b0;

    for (int column = 0; column < CORE_COLS; column++) begin
      for (int row = 0; row < CORE_ROWS; row++) begin
        for (int region = 0; region < REGIONS; region++) begin
          if (hit_map[slot][column][row][region] != '0) begin
            if (occupancy[column][row][region] >= int'(BUFFER_DEPTH)) begin
              lost_expected[column] += $countones(hit_map[slot][column][row][region]);
              loss_expected[slot] = 1'b1;
              hit_map[slot][column][row][region] = '0;
              hit_tot[slot][column][row][region] = '0;
            end else begin
              occupancy[column][row][region]++;
            end
          end
        end
      end
    end

    maybe_trigger(x);
    planned_crossing = x;
  endfunction

  // STIMULUS DRIVER
  // Fields that the matrix ignores in a clock carry random values, so that
  // the latency check sees a new word on every clock.
  always @(negedge clk) begin
    longint   next;
    trigger_t sent;

    next  = clock_count;
    // Like the periphery, the driver sends nothing until well after reset.
    bcast = '0;
    if (next >= ORIGIN - 2 * PHASES) begin
      bcast = bcast_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    end
    bcast.bx_strobe = 1'b0;
    bcast.sample_strobe = 1'b0;
    bcast.expire_valid = 1'b0;
    bcast.trig_valid = 1'b0;
    bcast.flush = 1'b0;
    bcast.tot_limit = '0;
    bcast.tw_enable = 1'b0;
    bcast.pixcfg.op = PIXCFG_NONE;
    for (int column = 0; column < CORE_COLS; column++) begin
      col_ready[column] = ($urandom_range(0, 99) < ready_percent);
    end

    void'(crossing_fields(bcast, next, sent));

    if (next >= ORIGIN && (next - ORIGIN) % PHASES == 2) begin
      plan_crossing((next - ORIGIN) / PHASES + 1);
      drive_discriminator();
    end

    add_command(bcast, next);
    note_write(bcast.pixcfg, next);
  end

  // BROADCAST LATENCY AT EVERY CORE AND COLUMN HEAD
  bcast_t      sent                [longint];
  int unsigned latency_checked = 0;

  function automatic bcast_t column_view(bcast_t word, int unsigned column);
    bcast_t view;
    view = word;
    if (word.pixcfg.op == PIXCFG_WRITE && !word.pixcfg.column_mask[column]) begin
      view.pixcfg.op = PIXCFG_NONE;
    end
    if (word.pixcfg.op == PIXCFG_READ && word.pixcfg.read_column / CORE_SIZE != column) begin
      view.pixcfg.op = PIXCFG_NONE;
    end
    view.pixcfg.column_mask = '0;
    view.pixcfg.read_column = word.pixcfg.read_column % CORE_SIZE;
    return view;
  endfunction

  always @(posedge clk) begin
    sent[clock_count] = bcast;
    if (sent.exists(clock_count - 2 * BCAST_LATENCY)) begin
      sent.delete(clock_count - 2 * BCAST_LATENCY);
    end
  end

  for (genvar column = 0; column < CORE_COLS; column++) begin : g_head_probe
    always @(posedge clk) begin
      if (rst_n && clock_count > ORIGIN && sent.exists(clock_count - BCAST_LATENCY)) begin
        check(
            u_matrix.g_column[column].u_column.u_head.trig_valid_q ==
              sent[clock_count-BCAST_LATENCY].trig_valid && (!sent[clock_count-BCAST_LATENCY]
              .trig_valid || u_matrix.g_column[column].u_column.u_head.trig_tag_q ==
              sent[clock_count-BCAST_LATENCY].trig_tag) &&
              u_matrix.g_column[column].u_column.u_head.flush_q ==
              sent[clock_count-BCAST_LATENCY].flush,
            $sformatf(
            "column head %0d trigger or flush differs from bcast_i %0d clocks earlier",
            column,
            BCAST_LATENCY
            ));
        latency_checked++;
      end
    end
  end

  // A core built as a library has no visible insides. Without it
  // (OMR_CORE_PROBES), every core's broadcast register is compared and one
  // core's token state takes an upset.
`ifdef OMR_CORE_PROBES
  event core_upset_due;

  for (genvar column = 0; column < CORE_COLS; column++) begin : g_core_probe_column
    for (genvar row = 0; row < CORE_ROWS; row++) begin : g_row
      always @(posedge clk) begin
        if (rst_n && clock_count > ORIGIN && sent.exists(clock_count - BCAST_LATENCY)) begin
          check(u_matrix.g_column[column].u_column.g_core[row].u_core.bcast_q == column_view(
                sent[clock_count-BCAST_LATENCY], column), $sformatf(
                "core (%0d, %0d) broadcast differs from bcast_i %0d clocks earlier",
                row,
                column,
                BCAST_LATENCY
                ));
          latency_checked++;
        end
      end
    end
  end

  always @(core_upset_due) begin
    u_matrix.g_column[CORE_COLS-2].u_column.g_core[CORE_ROWS-1].u_core.u_readout.u_state
        .u_copy_a.value_q[REGIONS+TAG_W] = !u_matrix.g_column[CORE_COLS-2].u_column
        .g_core[CORE_ROWS-1].u_core.u_readout.u_state.u_copy_a.value_q[REGIONS+TAG_W];
  end
`endif

  // CONFIGURATION WRITES AT THE PIXELS
  // A write driven before edge E changes pixel_analog_o on edge E + BCAST_LATENCY
  // in every core it selects. Its row is compared just before and just after.
  typedef struct {
    longint        edge_index;
    int unsigned   row;
    pixel_analog_t previous[PIXEL_COLS];
    pixel_analog_t written[PIXEL_COLS];
  } landing_t;

  pixel_cfg_t  applied              [PIXEL_ROWS] [PIXEL_COLS];
  landing_t    landings             [         $];
  int unsigned landings_checked = 0;

  function automatic void note_write(pixcfg_req_t request, longint next);
    landing_t landing;
    if (request.op != PIXCFG_WRITE || request.row >= PIXEL_ROWS) begin
      return;
    end
    landing.edge_index = next;
    landing.row = request.row;
    for (int col = 0; col < PIXEL_COLS; col++) begin
      landing.previous[col] = analog_of(applied[request.row][col]);
      if (request.column_mask[col/CORE_SIZE] && request.pixel_mask[col%CORE_SIZE]) begin
        applied[request.row][col] = (applied[request.row][col] & ~request.field_mask) |
            (request.data & request.field_mask);
      end
      landing.written[col] = analog_of(applied[request.row][col]);
    end
    landings.push_back(landing);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      foreach (landings[index]) begin
        if (clock_count == landings[index].edge_index + BCAST_LATENCY) begin
          for (int col = 0; col < PIXEL_COLS; col++) begin
            check(pixel_analog[landings[index].row][col] == landings[index].previous[col],
                  $sformatf(
                  "pixel (%0d, %0d) changed before its write landed", landings[index].row, col));
          end
        end
        if (clock_count == landings[index].edge_index + BCAST_LATENCY + 1) begin
          for (int col = 0; col < PIXEL_COLS; col++) begin
            check(pixel_analog[landings[index].row][col] == landings[index].written[col], $sformatf(
                  "pixel (%0d, %0d) drives %p after its write, expected %p",
                  landings[index].row,
                  col,
                  pixel_analog[landings[index].row][col],
                  landings[index].written[col]
                  ));
          end
          landings_checked++;
        end
      end
      while (landings.size() != 0 &&
             clock_count >= landings[0].edge_index + BCAST_LATENCY + 1) begin
        void'(landings.pop_front());
      end
    end
  end

  // HIT-OR
  // Crossing n shows on hit_or_o through every clock of crossing n+2.
  int unsigned hit_or_checked = 0;
  int unsigned hit_or_ones = 0;

  always @(posedge clk) begin
    if (rst_n && clock_count > ORIGIN + 2 * PHASES) begin
      longint x;
      x = (clock_count - ORIGIN - 1) / PHASES - 1;
      if (x >= 1 && x <= planned_crossing) begin
        check(hit_or == hit_or_expected[x%HISTORY], $sformatf(
              "hit-OR %b in crossing %0d, expected %b from crossing %0d",
              hit_or,
              x + 2,
              hit_or_expected[x%HISTORY],
              x
              ));
        hit_or_checked++;
        hit_or_ones += (hit_or != '0);
      end
    end
  end

  // LOSS BIT
  // Crossing n shows on lost_o through every clock of crossing n + LOSS_DELAY.
  int unsigned loss_checked = 0;
  int unsigned loss_high = 0;

  always @(posedge clk) begin
    if (rst_n && clock_count > ORIGIN + LOSS_DELAY * PHASES) begin
      longint x;
      x = (clock_count - ORIGIN - 1) / PHASES - (LOSS_DELAY - 1);
      if (x >= 0 && x <= planned_crossing) begin
        check(lost == loss_expected[x%HISTORY], $sformatf(
              "loss bit %b in crossing %0d, expected %b from crossing %0d",
              lost,
              x + LOSS_DELAY,
              loss_expected[x%HISTORY],
              x
              ));
        loss_checked++;
        loss_high += loss_expected[x%HISTORY];
      end
    end
  end

  // COLUMN OUTPUTS
  int unsigned records_seen = 0;
  int unsigned tokens_seen = 0;
  int unsigned token_count[MAX_TAGS];  // columns that delivered the token, per tag

  // FLUSH MODEL
  // Words that moved on the edge that ends A left before the flush. Every
  // other expected word goes with it, and every tag in flight returns.
  longint flush_crossing = -1;
  int unsigned flushed_words = 0;
  int unsigned kept_records = 0;  // records of crossings before a flush, read after it
  int unsigned flush_met_words = 0;
  int unsigned flush_met_stall = 0;
  int unsigned flush_cleared = 0;
  bit flush_after = 1'b0;

  function automatic void apply_flush();
    bit in_flight[MAX_TAGS];
    for (int column = 0; column < CORE_COLS; column++) begin
      foreach (expected[column][index]) begin
        if (expected[column][index].token) begin
          in_flight[expected[column][index].tag] = 1'b1;
        end else begin
          occupancy[column][expected[column][index].core_row][expected[column][index].region]--;
          flushed_words++;
        end
      end
      flush_met_words += expected[column].size() > 1;
      flush_met_stall += col_valid[column] && !col_ready[column];
      expected[column].delete();
    end
    for (int tag = 0; tag < MAX_TAGS; tag++) begin
      if (in_flight[tag]) begin
        token_count[tag] = 0;
        free_tags.push_back(tag);
      end
    end
    flush_crossing = (clock_count - ORIGIN) / PHASES;
  endfunction

  always @(posedge clk) begin
    if (rst_n && flush_after) begin
      check(col_valid == '0, $sformatf("column valid %b in the clock after a flush", col_valid));
      flush_cleared++;
    end
    flush_after <= rst_n && clock_count == flush_edge;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int column = 0; column < CORE_COLS; column++) begin
        lost_seen[column] += col_lost[column];
        if (col_valid[column] && col_ready[column]) begin
          if (expected[column].size() == 0) begin
            fail($sformatf("unexpected word %p in column %0d", col_word[column], column));
          end else begin
            check(col_word[column] == expected[column][0], $sformatf(
                  "column %0d word %p, expected %p", column, col_word[column], expected[column][0]
                  ));
            void'(expected[column].pop_front());
          end
          if (col_word[column].token) begin
            tokens_seen++;
            token_count[col_word[column].tag]++;
            if (token_count[col_word[column].tag] == CORE_COLS) begin
              token_count[col_word[column].tag] = 0;
              free_tags.push_back(col_word[column].tag);
            end
          end else begin
            records_seen++;
            kept_records += target_of[col_word[column].tag] < flush_crossing;
            if (col_word[column].core_row < CORE_ROWS) begin
              occupancy[column][col_word[column].core_row][col_word[column].region]--;
            end
          end
        end
      end
      if (clock_count == flush_edge) begin
        apply_flush();
      end
    end
  end

  task automatic drain(int unsigned limit);
    int unsigned waited;
    bit          busy;
    waited = 0;
    busy   = 1'b1;
    while (busy && waited < limit) begin
      @(negedge clk);
      waited++;
      busy = trigger_queue.size() != 0;
      for (int column = 0; column < CORE_COLS; column++) begin
        busy |= expected[column].size() != 0;
      end
    end
    for (int column = 0; column < CORE_COLS; column++) begin
      check(expected[column].size() == 0, $sformatf(
            "%0d words never left column %0d", expected[column].size(), column));
    end
  endtask

  task automatic check_loss();
    for (int column = 0; column < CORE_COLS; column++) begin
      check(lost_seen[column] == lost_expected[column], $sformatf(
            "column %0d counted %0d lost hits, expected %0d",
            column,
            lost_seen[column],
            lost_expected[column]
            ));
    end
  endtask

  // SEQUENCE
  initial begin
    longint                          at;
    longint                          x;
    pixel_cfg_t                      data;
    logic        [MAX_CORE_COLS-1:0] columns;
    int unsigned                     loss_cases;

    clear_model();
    applied = cfg;
    for (int column = 0; column < CORE_COLS; column++) begin
      lost_expected[column] = 0;
      lost_seen[column] = 0;
      for (int row = 0; row < CORE_ROWS; row++) begin
        for (int region = 0; region < REGIONS; region++) begin
          occupancy[column][row][region] = 0;
        end
      end
    end
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      token_count[tag] = 0;
    end
    bcast = '0;
    col_ready = '1;

    // Outputs held at zero in reset
    repeat (RESET_CLOCKS) @(negedge clk);
    check(hit_or == '0 && lost == 1'b0 && col_valid == '0 && pixcfg_rsp == '0 && seu == 1'b0,
          "outputs not zero in reset");
    release_reset(2);
    repeat (ORIGIN - 8) @(negedge clk);
    check_analog();

    // Configuration writes over random core columns, a read on the next clock
    // and one more read later. Reads stay a response time apart, as the
    // register file sends them.
    at = clock_count + 2;
    for (int index = 0; index < 24; index++) begin
      int unsigned row;
      row = $urandom_range(0, PIXEL_ROWS - 1);
      columns = MAX_CORE_COLS'({$urandom, $urandom});
      if (index % 4 == 0) begin
        columns = '1;
      end
      for (int write = 0; write < 3; write++) begin
        pixcfg(at, PIXCFG_WRITE, (write == 2) ? row : $urandom_range(0, PIXEL_ROWS - 1), 0, columns,
               CORE_SIZE'($urandom), PIXEL_CFG_W'($urandom), pixel_cfg_t'($urandom));
        at += 1 + $urandom_range(0, 2) * (2 - write);
      end
      pixcfg(at, PIXCFG_READ, row, $urandom_range(0, PIXEL_COLS - 1), '0, '0, '0, '0);
      at += RESPONSE_LIMIT + 2;
      pixcfg(at, PIXCFG_READ, $urandom_range(0, PIXEL_ROWS - 1), $urandom_range(0, PIXEL_COLS - 1),
             '0, '0, '0, '0);
      at += RESPONSE_LIMIT + 2;
    end
    // Pixels outside the matrix answer nothing
    pixcfg(at, PIXCFG_READ, PIXEL_ROWS, 0, '0, '0, '0, '0);
    pixcfg(at + RESPONSE_LIMIT + 2, PIXCFG_READ, 0, PIXEL_COLS, '0, '0, '0, '0);
    pixcfg(at + 2 * RESPONSE_LIMIT + 4, PIXCFG_WRITE, PIXEL_ROWS + 3, 0, '1, '1, '1, '1);
    wait_commands();
    check_analog();

    // Hit-OR: pixels disabled for the regions, hit-OR on a sample, noise everywhere
    at = clock_count + 2;
    for (int row = 0; row < PIXEL_ROWS; row++) begin
      data = '0;
      pixcfg(at, PIXCFG_WRITE, row, 0, '1, '1, '1, data);
      data.hit_or_en = 1'b1;
      pixcfg(at + 1, PIXCFG_WRITE, row, 0,
             MAX_CORE_COLS'({$urandom, $urandom}) & MAX_CORE_COLS'({$urandom, $urandom}),
             CORE_SIZE'($urandom) & CORE_SIZE'($urandom), PIXEL_CFG_W'(1) << 11, data);
      at += 2;
    end
    wait_commands();
    check_analog();
    noise_percent = 1;
    wait_crossings(150);
    noise_percent = 0;
    wait_crossings(4);
    check(hit_or_ones > 20 && hit_or_ones + 20 < hit_or_checked, $sformatf(
          "hit-OR phase saw %0d crossings with a group high of %0d", hit_or_ones, hit_or_checked));

    // Every pixel enabled, hit-OR off
    at = clock_count + 2;
    data = '0;
    data.enable = 1'b1;
    for (int row = 0; row < PIXEL_ROWS; row++) begin
      pixcfg(at + row, PIXCFG_WRITE, row, 0, '1, '1, '1, data);
    end
    wait_commands();
    check_analog();
    first_crossing = crossing_now() + 2;

    // Loss: a leading edge in every crossing of one region in several cores
    loss_cases = 0;
    x = planned_crossing + 3;
    for (int column = 0; column < CORE_COLS; column++) begin
      int unsigned row;
      row = (3 * column + 1) % CORE_ROWS;
      if (column % 3 == 2) begin
        continue;
      end
      loss_cases++;
      for (int step = 0; step < BUFFER_DEPTH + 3 + column % 2; step++) begin
        int unsigned prow;
        int unsigned pcol;
        prow = CORE_SIZE * row + 4 + step % 2;
        pcol = CORE_SIZE * column + 6;
        forced.push_back('{crossing: x + step, row: prow, col: pcol, length: 1});
        if (step % 2 == 1 && column % 4 == 0) begin
          forced.push_back('{crossing: x + step, row: prow, col: pcol + 1, length: 1});
        end
      end
    end
    while (planned_crossing < x + BUFFER_DEPTH + 6) @(negedge clk);
    wait_crossings(EXPIRY + 4);
    check_loss();
    check(loss_cases > 0 && lost_expected[0] > 0, "the loss case lost nothing in the model");
    check(loss_high >= PHASES, "the loss bit was never expected high in the loss case");

    // Readout traffic with back-pressure and upsets
    density = READOUT_DENSITY;
    trigger_percent = 40;
    ready_percent = 70;
    random_pulses = 1'b1;
    fork
      wait_crossings(CROSSINGS);
      begin
        wait_crossings(60);
        @(negedge clk);
        u_matrix.g_column[1].u_column.u_head.u_state.u_copy_b.value_q[TOKEN_DELAY-1] =
            !u_matrix.g_column[1].u_column.u_head.u_state.u_copy_b.value_q[TOKEN_DELAY-1];
        upsets++;
        wait_crossings(60);
        @(negedge clk);
        u_matrix.g_column[CORE_COLS-1].u_column.u_head.u_state.u_copy_c.value_q[TOKEN_DELAY] =
            !u_matrix.g_column[CORE_COLS-1].u_column.u_head.u_state.u_copy_c.value_q[TOKEN_DELAY];
        upsets++;
`ifdef OMR_CORE_PROBES
        wait_crossings(60);
        @(negedge clk);
        ->core_upset_due;
        upsets++;
`endif
      end
    join
    random_pulses   = 1'b0;
    trigger_percent = 0;
    wait_crossings(EXPIRY + 4);
    ready_percent = 100;
    drain(20_000);
    check_loss();

    // Flush behind stalled columns, then traffic with a flush every few
    // dozen crossings and the entries of untriggered crossings kept through it
    density = 4 * READOUT_DENSITY;
    trigger_percent = 100;
    ready_percent = 0;
    random_pulses = 1'b1;
    wait_crossings(NUM_TAGS);
    trigger_percent = 0;
    wait_crossings(4);
    check(col_valid != '0, "no column waits before the flush");
    flush_readout(0);
    density = READOUT_DENSITY;
    trigger_percent = 40;
    ready_percent = 70;
    repeat (CROSSINGS / 50) begin
      wait_crossings($urandom_range(20, 60));
      flush_readout(3 * PHASES);
    end
    random_pulses   = 1'b0;
    trigger_percent = 0;
    wait_crossings(EXPIRY + 4);
    ready_percent = 100;
    drain(20_000);
    check_loss();
    check(corrections == upsets, $sformatf(
          "%0d corrections reported for %0d upsets", corrections, upsets));
    check(responses.size() == 0, "configuration reads left unanswered");

    $display("flush: %0d flushes, %0d words dropped, %0d kept records, %0d busy and %0d stalled",
             flushes, flushed_words, kept_records, flush_met_words, flush_met_stall);
    finish_test($sformatf(
                "matrix: %0d latency checks, %0d reads, %0d hit-OR crossings (%0d high), %0d loss bit clocks (%0d high), %0d records",
                latency_checked,
                reads_checked,
                hit_or_checked,
                hit_or_ones,
                loss_checked,
                loss_high,
                records_seen
                ),
                latency_checked != 0 && landings_checked != 0 && reads_checked != 0 && tokens_seen != 0 &&
                    loss_checked > loss_high &&
                    reads_unanswerable != 0 && records_seen != 0 && flushes > 5 &&
                    flush_cleared == flushes && flushed_words != 0 && kept_records != 0 &&
                    flush_met_stall != 0);
  end

endmodule
