// One core with its sixteen regions against a model of configuration, hit-OR, loss and readout order.
`timescale 1ns / 1ps

module tb_core;
  import omr_pkg::*;

  parameter int unsigned CORE_ROW = 5;
  parameter int unsigned BUFFER_DEPTH = 4;
  parameter int unsigned NUM_TAGS = 8;
  parameter int unsigned CROSSINGS = 900;  // random readout traffic

  localparam int unsigned PIXEL_ROWS = CORE_SIZE;
  localparam int unsigned PIXEL_COLS = CORE_SIZE;
  localparam int unsigned ROW_BASE = CORE_SIZE * CORE_ROW;
  localparam int unsigned REGIONS = REGIONS_PER_CORE;
  localparam int unsigned PIXELS = PIXELS_PER_REGION;
  localparam int unsigned LATENCY = 1;  // the core registers its broadcast
  localparam longint ORIGIN = 40;  // clock edge that samples crossing 0
  localparam int unsigned READ_GAP = 4;  // a core answers one read at a time
  localparam int unsigned LOST_IN_MAX = 900;  // chain count from the core above
  localparam int unsigned WATCHDOG = 80_000;
  localparam int unsigned RESET_CLOCKS = 6;

  `include "column_bench.svh"

  // DESIGN UNDER TEST
  bcast_t                                       bcast;
  logic          [CORE_SIZE-1:0][CORE_SIZE-1:0] discriminator;
  pixel_analog_t [CORE_SIZE-1:0][CORE_SIZE-1:0] pixel_analog;
  hit_or_t                                      hit_or;
  logic                                         up_valid;
  col_word_t                                    up_word;
  logic                                         up_ready;
  logic                                         down_valid;
  col_word_t                                    down_word;
  logic                                         down_ready;
  logic          [   LOSS_W-1:0]                lost_in;
  logic          [   LOSS_W-1:0]                lost_out;
  pixcfg_rsp_t                                  pixcfg_rsp;
  logic                                         seu;

  omr_core #(
      .BUFFER_DEPTH(BUFFER_DEPTH)
  ) u_core (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .core_row_i     (ROW_W'(CORE_ROW)),
      .bcast_i        (bcast),
      .discriminator_i(discriminator),
      .pixel_analog_o (pixel_analog),
      .hit_or_o       (hit_or),
      .up_valid_i     (up_valid),
      .up_word_i      (up_word),
      .up_ready_o     (up_ready),
      .down_valid_o   (down_valid),
      .down_word_o    (down_word),
      .down_ready_i   (down_ready),
      .lost_i         (lost_in),
      .lost_o         (lost_out),
      .pixcfg_rsp_o   (pixcfg_rsp),
      .seu_o          (seu)
  );

  `include "pixel_bench.svh"

  // REGION MODEL
  logic [PIXELS-1:0] hit_map[HISTORY][REGIONS];
  tot_t hit_tot[HISTORY][REGIONS];
  longint lost_through[HISTORY];  // model loss up to that crossing
  int occupancy[REGIONS];
  longint lost_expected = 0;

  // Traffic knobs
  int unsigned density = 0;  // percent of regions with a new pulse per crossing
  int unsigned noise_percent = 0;  // single samples of one, on every pixel
  int unsigned up_percent = 100;  // chance that a waiting word from above is offered
  int unsigned up_records = 0;  // most records from above per tag
  int unsigned token_spread = 0;  // clocks a token may lag its delay
  bit lost_traffic = 1'b0;

  function automatic int unsigned row_in_region(int unsigned region, int unsigned pixel);
    return 2 * (region / 4) + pixel / 2;
  endfunction

  function automatic int unsigned col_in_region(int unsigned region, int unsigned pixel);
    return 2 * (region % 4) + pixel % 2;
  endfunction

  function automatic void force_pulse(longint crossing, int unsigned region, int unsigned pixel,
                                      int unsigned length);
    forced.push_back('{crossing: crossing, row: row_in_region(region, pixel),
                     col: col_in_region(region, pixel), length: length});
  endfunction

  // TRIGGERS
  longint target_of[MAX_TAGS];  // crossing of each tag in flight

  function automatic void issue_trigger(longint at, longint target, int unsigned tag);
    triggered[target%HISTORY] = 1'b1;
    target_of[tag] = target;
    trigger_queue.push_back('{crossing: at, stamp: STAMP_W'(target), tag: tag});
  endfunction

  // CROSSING PLAN
  // Runs in phase 2 of the crossing before, so the discriminator is stable
  // long before the strobe samples it.
  function automatic void plan_crossing(longint x);
    int unsigned slot;
    longint      gone;
    bit          previous[PIXEL_ROWS][PIXEL_COLS];

    slot = x % HISTORY;
    gone = x - EXPIRY - 1;
    triggered[slot] = 1'b0;
    for (int region = 0; region < REGIONS; region++) begin
      if (gone >= 1 && !triggered[gone%HISTORY] && hit_map[gone%HISTORY][region] != '0) begin
        occupancy[region]--;
      end
      hit_map[slot][region] = '0;
      hit_tot[slot][region] = '0;
    end

    previous = sample_now;
    start_forced(x);
    for (int region = 0; region < REGIONS; region++) begin
      if ($urandom_range(0, 99) < density && occupancy[region] <= int'(BUFFER_DEPTH) - 2) begin
        pulse_region(row_in_region(region, 0), col_in_region(region, 0), 8);
      end
    end

    // Samples and leading edges
    for (int row = 0; row < PIXEL_ROWS; row++) begin
      for (int col = 0; col < PIXEL_COLS; col++) begin
        sample_now[row][col] = remaining[row][col] != 0 || $urandom_range(0, 99) < noise_percent;
        if (remaining[row][col] != 0) begin
          remaining[row][col]--;
        end
        if (sample_now[row][col] && !previous[row][col] && cfg[row][col].enable) begin
          hit_map[slot][region_of(row, col)][pixel_of(row, col)] = 1'b1;
          hit_tot[slot][region_of(row, col)][pixel_of(row, col)] = pending_code[row][col];
        end
      end
    end
    hit_or_expected[slot] = hit_or_groups();
    loss_expected[slot]   = 1'b0;

    // Entries, or loss when the buffer is full
    for (int region = 0; region < REGIONS; region++) begin
      if (hit_map[slot][region] != '0) begin
        if (occupancy[region] >= int'(BUFFER_DEPTH)) begin
          lost_expected += $countones(hit_map[slot][region]);
          loss_expected[slot]   = 1'b1;
          hit_map[slot][region] = '0;
          hit_tot[slot][region] = '0;
        end else begin
          occupancy[region]++;
        end
      end
    end
    lost_through[slot] = lost_expected;

    maybe_trigger(x);
    planned_crossing = x;
  endfunction

  // TRAFFIC FROM ABOVE AND EXPECTED WORDS
  // Every broadcast tag brings a few records of the cores above and then its
  // token, which leaves no earlier than TOKEN_DELAY clocks after the trigger.
  typedef struct {
    col_word_t word;
    longint    offer_at;
  } offer_t;

  offer_t      up_queue              [$];
  col_word_t   expected              [$];
  int unsigned multi_region_tags = 0;

  function automatic col_word_t random_up_record(int unsigned tag);
    col_word_t word;
    word = '0;
    word.stale = 1'($urandom);
    word.tag = TAG_W'(tag);
    word.core_row = ROW_W'($urandom_range(0, CORE_ROW - 1));
    word.region = REGION_W'($urandom);
    word.hit_map = PIXELS'($urandom_range(1, (1 << PIXELS) - 1));
    for (int pixel = 0; pixel < PIXELS; pixel++) begin
      word.tot[pixel] = word.hit_map[pixel] ? TOT_W'($urandom_range(1, 15)) : '0;
    end
    return word;
  endfunction

  function automatic void send_words(trigger_t sent, longint trigger_edge);
    int unsigned slot;
    int unsigned own;
    col_word_t   word;

    slot = sent.stamp % HISTORY;
    repeat ($urandom_range(
        0, up_records
    )) begin
      word = random_up_record(sent.tag);
      up_queue.push_back('{word: word, offer_at: 0});
      expected.push_back(word);
    end
    own = 0;
    for (int region = 0; region < REGIONS; region++) begin
      if (hit_map[slot][region] != '0) begin
        word = '0;
        word.tag = TAG_W'(sent.tag);
        word.core_row = ROW_W'(CORE_ROW);
        word.region = REGION_W'(region);
        word.hit_map = hit_map[slot][region];
        word.tot = hit_tot[slot][region];
        expected.push_back(word);
        own++;
      end
    end
    multi_region_tags += (own >= 2);
    word = '{token: 1'b1, tag: TAG_W'(sent.tag), default: '0};
    expected.push_back(word);
    up_queue.push_back('{word: word,
                       offer_at: trigger_edge + TOKEN_DELAY + 1 + $urandom_range(0, token_spread)
                       });
  endfunction

  // STIMULUS DRIVER
  // Fields without their valid bit carry random values, and so does the word
  // from above while its valid is low.
  bit up_taken = 1'b0;
  bit up_flushed = 1'b0;

  always @(negedge clk) begin
    longint   next;
    trigger_t sent;

    next  = clock_count;
    bcast = '0;
    if (next >= ORIGIN - 2 * PHASES) begin
      bcast = bcast_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    end
    bcast.bx_strobe = 1'b0;
    bcast.sample_strobe = 1'b0;
    bcast.expire_valid = 1'b0;
    bcast.trig_valid = 1'b0;
    bcast.flush = 1'b0;
    bcast.tot_limit = tot_limit;
    bcast.tw_enable = 1'b0;
    bcast.pixcfg.op = PIXCFG_NONE;
    if (crossing_fields(bcast, next, sent)) begin
      send_words(sent, next);
    end
    add_command(bcast, next);

    if (next >= ORIGIN && (next - ORIGIN) % PHASES == 2) begin
      plan_crossing((next - ORIGIN) / PHASES + 1);
      drive_discriminator();
    end

    // The chain count moves in phases 1 to 4 only, so both sums settle by phase 7.
    lost_in = '0;
    if (lost_traffic && next > ORIGIN && (next - ORIGIN) % PHASES inside {[1 : 4]}) begin
      lost_in = LOSS_W'($urandom_range(0, LOST_IN_MAX));
    end

    down_ready = $urandom_range(0, 99) < ready_percent;

    // The stage above is emptied by a flush too, so its valid falls.
    if (!up_valid || up_taken || up_flushed) begin
      up_valid = 1'b0;
      up_word  = col_word_t'({$urandom, $urandom});
      if (up_queue.size() != 0 && up_queue[0].offer_at <= next && $urandom_range(
              0, 99
          ) < up_percent) begin
        up_valid = 1'b1;
        up_word  = up_queue[0].word;
      end
    end
    up_taken   = 1'b0;
    up_flushed = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n && up_valid && up_ready) begin
      void'(up_queue.pop_front());
      up_taken = 1'b1;
    end
    if (rst_n && clock_count == flush_edge) begin
      up_queue.delete();
      up_flushed = 1'b1;
    end
  end

  // DOWN PORT
  col_word_t   held_word;
  bit          held = 1'b0;
  int unsigned own_records = 0;
  int unsigned passed_records = 0;
  int unsigned tokens_seen = 0;

  // FLUSH MODEL
  // Words that moved on the edge that ends A left before the flush. Every
  // other expected word goes, its entries are free and its tag returns.
  longint      flush_crossing = -1;
  int unsigned flushed_words = 0;
  int unsigned kept_records = 0;  // own records of crossings before a flush, read after it
  int unsigned flush_met_hold = 0;
  int unsigned flush_met_wait = 0;  // the held token waited on an entry not yet readable
  int unsigned flush_met_words = 0;
  int unsigned flush_met_up = 0;
  int unsigned flush_cleared = 0;
  bit          flush_after = 1'b0;

  function automatic void apply_flush();
    foreach (expected[index]) begin
      if (expected[index].token) begin
        free_tags.push_back(expected[index].tag);
      end else if (expected[index].core_row == ROW_W'(CORE_ROW)) begin
        occupancy[expected[index].region]--;
        flushed_words++;
      end
    end
    expected.delete();
    flush_met_hold += u_core.u_readout.hold_o;
    flush_met_wait += u_core.u_readout.hold_o && u_core.u_readout.wait_q != '0;
    flush_met_words += down_valid;
    flush_met_up += up_valid && !up_ready;
    flush_crossing = (clock_count - ORIGIN) / PHASES;
  endfunction

  always @(posedge clk) begin
    if (rst_n && flush_after) begin
      check(!down_valid && !u_core.u_readout.hold_o,
            "down valid or a held token in the clock after a flush");
      flush_cleared++;
    end
    flush_after <= rst_n && clock_count == flush_edge;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (held) begin
        check(down_valid && down_word == held_word,
              "down word changed or lost valid before it was taken");
      end
      held      <= down_valid && !down_ready;
      held_word <= down_word;
      if (down_valid && down_ready) begin
        if (expected.size() == 0) begin
          fail($sformatf("unexpected down word %p", down_word));
        end else begin
          check(down_word == expected[0], $sformatf(
                "down word %p, expected %p", down_word, expected[0]));
          void'(expected.pop_front());
        end
        if (down_word.token) begin
          tokens_seen++;
          free_tags.push_back(down_word.tag);
        end else if (down_word.core_row == ROW_W'(CORE_ROW)) begin
          own_records++;
          occupancy[down_word.region]--;
          kept_records += target_of[down_word.tag] < flush_crossing;
        end else begin
          passed_records++;
        end
      end
      if (clock_count == flush_edge) begin
        apply_flush();
        held <= 1'b0;
      end
    end
  end

  // LOST HITS
  // lost_o must carry lost_i and every hit lost by the regions, each once.
  longint      lost_in_sum = 0;
  longint      lost_out_sum = 0;
  int unsigned lost_checked = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      lost_in_sum += lost_in;
      lost_out_sum += lost_out;
      if (clock_count > ORIGIN + PHASES && (clock_count - ORIGIN) % PHASES == PHASES - 1) begin
        longint x;
        x = (clock_count - ORIGIN) / PHASES;
        if (x >= 1 && x <= planned_crossing) begin
          check(lost_out_sum == lost_in_sum + lost_through[x%HISTORY], $sformatf(
                "lost_o summed to %0d by crossing %0d, expected %0d from lost_i and %0d lost hits",
                lost_out_sum,
                x,
                lost_in_sum + lost_through[x%HISTORY],
                lost_through[x%HISTORY]
                ));
          lost_checked++;
        end
      end
    end
  end

  // HIT-OR
  // The core shows crossing x on every clock after the strobe that samples
  // it, up to and including the next strobe. The matrix edge adds a crossing.
  // The loss bit shown with the groups of crossing x is that of crossing x-1.
  int unsigned hit_or_checked = 0;
  int unsigned group_high         [HIT_OR_GROUPS];
  int unsigned group_low          [HIT_OR_GROUPS];
  int unsigned loss_high = 0;
  int unsigned loss_low = 0;

  always @(posedge clk) begin
    if (rst_n && clock_count > ORIGIN + PHASES) begin
      longint x;
      x = (clock_count - ORIGIN - 1) / PHASES;
      if (x >= 1 && x <= planned_crossing) begin
        check(
            hit_or.group == hit_or_expected[x%HISTORY], $sformatf(
            "hit-OR %b after crossing %0d, expected %b", hit_or.group, x, hit_or_expected[x%HISTORY]
            ));
        check(hit_or.lost == loss_expected[(x-1)%HISTORY], $sformatf(
              "loss bit %b after crossing %0d, expected %b from crossing %0d",
              hit_or.lost,
              x,
              loss_expected[(x-1)%HISTORY],
              x - 1
              ));
        if (loss_expected[(x-1)%HISTORY]) begin
          loss_high++;
        end else begin
          loss_low++;
        end
        hit_or_checked++;
        for (int group = 0; group < HIT_OR_GROUPS; group++) begin
          if (hit_or_expected[x%HISTORY][group]) begin
            group_high[group]++;
          end else begin
            group_low[group]++;
          end
        end
      end
    end
  end

  // UPSETS
  // Bit 22 holds the token, bits 21 to 16 its tag and bits 15 to 0 the regions done.
  task automatic upset_token_state(int unsigned position);
    @(negedge clk);
    u_core.u_readout.u_state.u_copy_b.value_q[position] =
        !u_core.u_readout.u_state.u_copy_b.value_q[position];
    upsets++;
  endtask

  // SEQUENCING
  function automatic pixel_cfg_t field_mask(int unsigned field);
    pixel_cfg_t mask;
    mask = '0;
    case (field)
      0: mask.threshold_trim = '1;
      1: mask.feedback_trim = '1;
      2: mask.enable = 1'b1;
      3: mask.inject_en = 1'b1;
      default: mask.hit_or_en = 1'b1;
    endcase
    return mask;
  endfunction

  task automatic read_row(inout longint at, input int unsigned row);
    for (int col = 0; col < PIXEL_COLS; col++) begin
      pixcfg(at, PIXCFG_READ, row, col, '1, '0, '0, '0);
      at += READ_GAP;
    end
  endtask

  task automatic read_core(inout longint at);
    for (int row = 0; row < PIXEL_ROWS; row++) begin
      read_row(at, ROW_BASE + row);
    end
  endtask

  task automatic drain(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while ((expected.size() != 0 || up_queue.size() != 0 || trigger_queue.size() != 0) &&
           waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(expected.size() == 0, $sformatf("%0d down words never came", expected.size()));
  endtask

  task automatic readout_phase(int unsigned crossings, int unsigned hit_density,
                               int unsigned trigger_rate, int unsigned ready);
    density = hit_density;
    trigger_percent = trigger_rate;
    ready_percent = ready;
    wait_crossings(crossings);
    density = 0;
    trigger_percent = 0;
    wait_crossings(EXPIRY + 4);
    ready_percent = 100;
    drain(20_000);
  endtask

  initial begin
    longint      at;
    longint      x;
    pixel_cfg_t  data;
    bit          groups_seen;
    int unsigned tag;
    int unsigned words_before;

    clear_model();
    for (int slot = 0; slot < HISTORY; slot++) begin
      lost_through[slot] = 0;
      for (int region = 0; region < REGIONS; region++) begin
        hit_map[slot][region] = '0;
        hit_tot[slot][region] = '0;
      end
    end
    for (int region = 0; region < REGIONS; region++) begin
      occupancy[region] = 0;
    end
    for (int group = 0; group < HIT_OR_GROUPS; group++) begin
      group_high[group] = 0;
      group_low[group]  = 0;
    end
    bcast = '0;
    up_valid = 1'b0;
    up_word = '0;
    down_ready = 1'b1;
    lost_in = '0;

    // Outputs held at zero in reset
    repeat (RESET_CLOCKS) @(negedge clk);
    check(!down_valid && hit_or == '0 && lost_out == '0 && pixcfg_rsp == '0 && !seu,
          "outputs not zero in reset");
    release_reset(2);
    lost_traffic = 1'b1;
    while (clock_count < ORIGIN) @(negedge clk);
    check_analog();

    // Every pixel read before any write, and reads of other cores' rows
    at = clock_count + 2;
    read_core(at);
    pixcfg(at, PIXCFG_READ, ROW_BASE - 1, 2, '1, '0, '0, '0);
    pixcfg(at + READ_GAP, PIXCFG_READ, ROW_BASE + CORE_SIZE, 5, '1, '0, '0, '0);
    wait_commands();

    // Each field written alone and then left alone by a write of all the others
    for (int field = 0; field < 5; field++) begin
      int unsigned                 row;
      logic        [CORE_SIZE-1:0] mask;
      at   = clock_count + 2;
      row  = ROW_BASE + $urandom_range(0, CORE_SIZE - 1);
      mask = CORE_SIZE'($urandom_range(1, (1 << CORE_SIZE) - 2));
      pixcfg(at, PIXCFG_WRITE, row, 0, '1, mask, field_mask(field), pixel_cfg_t'($urandom));
      pixcfg(at + 1, PIXCFG_WRITE, row - CORE_SIZE, 0, '1, '1, '1, pixel_cfg_t'($urandom));
      at += 2;
      read_row(at, row);
      pixcfg(at, PIXCFG_WRITE, row, 0, '1, ~mask | CORE_SIZE'(1) << $urandom_range(0, 7),
             ~field_mask(field), pixel_cfg_t'($urandom));
      pixcfg(at + 1, PIXCFG_WRITE, row + CORE_SIZE, 0, '1, '1, '1, pixel_cfg_t'($urandom));
      at += 2;
      read_row(at, row);
      wait_commands();
      check_analog();
    end

    // Random writes over this core and its neighbours, some read on the next clock
    at = clock_count + 2;
    for (int index = 0; index < 80; index++) begin
      int unsigned row;
      row = ROW_BASE - CORE_SIZE + $urandom_range(0, 3 * CORE_SIZE - 1);
      pixcfg(at, PIXCFG_WRITE, row, 0, '1, CORE_SIZE'($urandom), PIXEL_CFG_W'($urandom),
             pixel_cfg_t'($urandom));
      at += 1;
      if (index % 3 == 0) begin
        pixcfg(at, PIXCFG_READ, row, $urandom_range(0, CORE_SIZE - 1), '1, '0, '0, '0);
        at += READ_GAP;
      end else begin
        at += $urandom_range(0, 2);
      end
    end
    read_core(at);
    wait_commands();
    check_analog();

    // Hit-OR: every pixel cleared, then random enables and hit-OR enables
    at = clock_count + 2;
    for (int row = 0; row < PIXEL_ROWS; row++) begin
      data = '0;
      pixcfg(at, PIXCFG_WRITE, ROW_BASE + row, 0, '1, '1, '1, data);
      data.enable = 1'b1;
      pixcfg(at + 1, PIXCFG_WRITE, ROW_BASE + row, 0, '1, CORE_SIZE'($urandom), field_mask(2),
             data);
      data.hit_or_en = 1'b1;
      pixcfg(at + 2, PIXCFG_WRITE, ROW_BASE + row, 0, '1, CORE_SIZE'($urandom), field_mask(4),
             data);
      at += 3;
    end
    wait_commands();
    check_analog();

    // Noise on every pixel: the hit-OR follows the hit-OR pixels only, and the
    // enabled pixels fill some buffers, so hits are lost on the way.
    noise_percent = 6;
    wait_crossings(200);
    noise_percent = 0;
    wait_crossings(EXPIRY + 4);
    groups_seen = 1'b1;
    for (int group = 0; group < HIT_OR_GROUPS; group++) begin
      groups_seen &= group_high[group] > 10 && group_low[group] > 10;
    end
    check(groups_seen, "a hit-OR group stayed high or low through the noise");
    check(lost_expected > 0, "the noise lost no hits in the model");

    // Full buffers with no trigger: a leading edge in every crossing for longer
    // than the buffer lasts, in both regions of one pair and in single regions.
    at = clock_count + 2;
    data = '0;
    data.enable = 1'b1;
    for (int row = 0; row < PIXEL_ROWS; row++) begin
      pixcfg(at + row, PIXCFG_WRITE, ROW_BASE + row, 0, '1, '1, '1, data);
    end
    wait_commands();
    begin
      int unsigned regions[5] = '{0, 1, 6, 11, 15};
      int unsigned steps[5] = '{
          BUFFER_DEPTH + 3,
          BUFFER_DEPTH + 2,
          BUFFER_DEPTH + 1,
          BUFFER_DEPTH + 4,
          BUFFER_DEPTH + 2
      };
      longint lost_before;
      lost_before = lost_expected;
      x = planned_crossing + 3;
      foreach (regions[index]) begin
        for (int step = 0; step < steps[index]; step++) begin
          int unsigned region;
          region = regions[index];
          if (step % 2 == 0) begin
            force_pulse(x + step, region, 0, 1);
          end else begin
            force_pulse(x + step, region, 1, 1);
            force_pulse(x + step, region, 3, 1);
          end
        end
      end
      while (planned_crossing < x + BUFFER_DEPTH + 6) @(negedge clk);
      wait_crossings(EXPIRY + 4);
      check(lost_expected > lost_before, "the full buffers lost nothing in the model");
      check(loss_high >= PHASES, "the loss bit was never expected high");
    end

    // Readout: hit-OR on a sample of pixels, every pixel enabled
    at = clock_count + 2;
    data = '0;
    data.hit_or_en = 1'b1;
    for (int row = 0; row < PIXEL_ROWS; row++) begin
      pixcfg(at + row, PIXCFG_WRITE, ROW_BASE + row, 0, '1, CORE_SIZE'($urandom), field_mask(4),
             data);
    end
    wait_commands();
    check_analog();
    first_crossing  = crossing_now() + 2;

    // Tokens back to back: a trigger in every crossing and no hits
    trigger_percent = 100;
    wait_crossings(4 * NUM_TAGS);
    trigger_percent = 0;
    drain(4000);

    // Tags piled up behind a stalled down port, records from above waiting
    up_records = 2;
    readout_phase(3 * NUM_TAGS, 30, 100, 0);

    // Random traffic with back-pressure on both sides, late tokens and upsets
    up_records   = 3;
    up_percent   = 70;
    token_spread = 40;
    fork
      readout_phase(CROSSINGS, 20, 40, 60);
      begin
        wait_crossings(100);
        upset_token_state(22);
        wait_crossings(80);
        upset_token_state(17);
        wait_crossings(80);
        upset_token_state(3);
      end
    join

    // Flush behind a stalled down port, with words from above waiting
    up_records = 2;
    up_percent = 100;
    token_spread = 0;
    density = 30;
    trigger_percent = 100;
    ready_percent = 0;
    wait_crossings(2 * NUM_TAGS);
    trigger_percent = 0;
    density = 0;
    wait_crossings(4);
    check(down_valid && up_valid && !up_ready, "the port did not stall before the flush");
    flush_readout(0);
    ready_percent = 100;
    words_before  = own_records + passed_records + tokens_seen;
    wait_crossings(4);
    check(own_records + passed_records + tokens_seen == words_before, "words after the flush");

    // Flush while the token waits on a region whose pulse is still counting
    wait_crossings(EXPIRY + 4);
    x = planned_crossing + 3;
    force_pulse(x, 4, 0, 3);
    force_pulse(x, 7, 1, 20);
    force_pulse(x, 12, 2, 2);
    while (planned_crossing < x + 1) @(negedge clk);
    up_records = 0;
    tag = free_tags.pop_front();
    issue_trigger(x + 2, x, tag);
    wait_crossings(6);
    check(
        u_core.u_readout.hold_o && u_core.u_readout.read_tag_o == TAG_W'(tag) &&
          u_core.u_readout.wait_q != '0,
        "the token is not waiting on region 7 at the flush");
    flush_readout(0);
    drain(4000);

    // Traffic with a flush every few dozen crossings
    up_records   = 3;
    up_percent   = 70;
    token_spread = 40;
    fork
      readout_phase(CROSSINGS / 2, 20, 40, 60);
      begin
        repeat (CROSSINGS / 80) begin
          wait_crossings($urandom_range(20, 60));
          flush_readout(3 * PHASES);
        end
      end
    join

    // Several regions of one crossing, read in region order behind a slow port
    x = planned_crossing + 3;
    force_pulse(x, 15, 3, 2);
    force_pulse(x, 9, 0, 14);
    force_pulse(x, 9, 2, 3);
    force_pulse(x, 6, 1, 18);
    force_pulse(x, 3, 2, 1);
    force_pulse(x, 0, 0, 5);
    force_pulse(x, 12, 1, 9);
    while (planned_crossing < x + 1) @(negedge clk);
    ready_percent = 30;
    issue_trigger(x + 2, x, free_tags.pop_front());
    drain(8000);
    ready_percent = 100;

    // Truncation below the overflow code
    wait_crossings(EXPIRY + 4);
    tot_limit = 6;
    readout_phase(CROSSINGS / 3, 20, 40, 70);
    wait_crossings(4);
    tot_limit = 0;
    lost_traffic = 1'b0;
    wait_crossings(2);

    check(lost_out_sum == lost_in_sum + lost_expected, $sformatf(
          "lost_o summed to %0d, expected %0d", lost_out_sum, lost_in_sum + lost_expected));
    check(corrections == upsets, $sformatf(
          "%0d corrections reported for %0d upsets", corrections, upsets));
    check(responses.size() == 0, "configuration reads left unanswered");
    check(up_queue.size() == 0, "words from above never taken");

    $display("flush: %0d flushes, %0d own words dropped, %0d kept records, met %0d holds,",
             flushes, flushed_words, kept_records, flush_met_hold);
    $display("  %0d stale waits, %0d down words and %0d stalled words from above", flush_met_wait,
             flush_met_words, flush_met_up);
    finish_test($sformatf(
                "core: %0d own records, %0d passed, %0d tokens, %0d multi-region tags, %0d reads, %0d lost, %0d hit-OR clocks (%0d with the loss bit)",
                own_records,
                passed_records,
                tokens_seen,
                multi_region_tags,
                reads_checked,
                lost_expected,
                hit_or_checked,
                loss_high
                ),
                own_records > 100 && passed_records > 100 && multi_region_tags > 10 &&
                    reads_checked > 100 && reads_unanswerable > 10 && lost_checked > 100 &&
                    hit_or_checked > 1000 && loss_high >= PHASES && loss_low > 1000 &&
                    flushes > 5 && flush_cleared == flushes &&
                    flushed_words != 0 && kept_records != 0 && flush_met_wait != 0 &&
                    flush_met_words != 0 && flush_met_up != 0);
  end

endmodule
