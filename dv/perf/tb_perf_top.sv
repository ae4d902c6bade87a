// Hits of triggered crossings read out of the RTL chip under random triggers at the design point.
`timescale 1ns / 1ps

module tb_perf_top;
  import omr_pkg::*;
  import omr_symbols_pkg::*;
  import omr_perf_pkg::*;
  import fmt_tb_pkg::*;
  import lane_rx_pkg::*;
  import omr_perf_link_pkg::*;

  parameter int unsigned CORE_ROWS = 8;
  parameter int unsigned CORE_COLS = 8;
  parameter int unsigned BUFFER_DEPTH = 8;
  parameter int unsigned NUM_TAGS = 32;

  localparam int unsigned PIXEL_ROWS = CORE_ROWS * CORE_SIZE;
  localparam int unsigned PIXEL_COLS = CORE_COLS * CORE_SIZE;
  localparam int unsigned REGIONS_PER_COLUMN = CORE_ROWS * REGIONS_PER_CORE;
  localparam logic [CHIP_ID_W-1:0] CHIP_ID = 3'd5;
  localparam int unsigned SYNC_FRAMES = 16;
  localparam int unsigned FIRST_TRIGGERED = 1200;  // crossing, once the buffers are in equilibrium
  localparam int unsigned DRAIN_CROSSINGS = 1000;
  localparam int unsigned MARKER_PERIOD = 1024;  // LINK register reset value
  localparam int unsigned MAX_COLUMN_RECORDS = 64;  // histogram range of records per column
  localparam real CROSSING_NS = 25.0;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;

  always #5 clk = ~clk;

  // DESIGN UNDER TEST
  logic [3:0] cmd_nibble;
  logic [PIXEL_ROWS-1:0][PIXEL_COLS-1:0] discriminator;
  logic bx_clk;
  logic [LANES-1:0][LANE_WORD_W-1:0] lane_word;

  omr_top #(
      .CORE_ROWS   (CORE_ROWS),
      .CORE_COLS   (CORE_COLS),
      .BUFFER_DEPTH(BUFFER_DEPTH),
      .NUM_TAGS    (NUM_TAGS),
      .MAX_LATENCY (LATENCY)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .chip_id_i       (CHIP_ID),
      .cmd_nibble_i    (cmd_nibble),
      .discriminator_i (discriminator),
      .bx_clk_o        (bx_clk),
      .lane_word_o     (lane_word),
      .pixel_analog_o  (),
      .cal_inject_o    (),
      .cal_fine_delay_o(),
      .hit_or_o        (),
      .adc_select_o    (),
      .adc_start_o     (),
      .adc_valid_i     (1'b0),
      .adc_data_i      ('0)
  );

  // EVENTS
  class top_event extends fmt_event;
    int arrival;  // crossing in which the trigger frame ended
    int crossing;  // triggered crossing
    int hits;
    pixel_mask_t masks[int];  // by region key
    logic [PIXELS_PER_REGION-1:0][TOT_W-1:0] tots[int];
    pixel_mask_t overflow[int];  // hits whose entry found the region buffer full
    pixel_mask_t busy[int];  // of those, lost while a triggered entry waited for its read
    bit edge_refused;  // anywhere in the matrix, in this crossing or the next
  endclass

  // Every hit the sensor model puts in a triggered crossing is looked up in
  // the decoded records of its event.
  class top_checker extends perf_checker;
    longint hits;
    longint found;
    longint lost_tagged;
    longint lost_untagged;
    longint extra;
    longint wrong_tot;
    longint overflow_lost;
    longint overflow_busy;
    longint overflow_found;  // predicted lost by the buffer rule, but read out
    longint readout_lost;
    longint cut;  // missing from an event flagged as truncated
    longint unflagged_misses;
    longint flagged_complete;
    longint flagged_unexplained;

    virtual function void close_event(logic [63:0] payload);
      evt_trailer_t trailer;
      top_event item;
      int position = 0;
      int total = data_blocks.size() * BLOCK_W;
      int previous_key = -1;
      logic [COL_W-1:0] column = '0;
      logic [ROW_W-1:0] row = '0;
      logic [REGION_W-1:0] region = '0;
      trailer = payload[36-:$bits(evt_trailer_t)];
      check(in_event, "trailer outside an event");
      if (!in_event) return;
      in_event = 0;
      void'($cast(item, current));
      check(payload[55:53] == chip_id && payload[52:37] == current.header.l1id, $sformatf(
            "trailer of L1ID %04h does not match its header", current.header.l1id));

      // RECORDS
      for (int index = 0; index < int'(trailer.count); index++) begin
        logic [PIXELS_PER_REGION-1:0] hit_map;
        logic [PIXELS_PER_REGION-1:0][TOT_W-1:0] tot;
        int key;
        if (take(position, 1, total) == 0) begin
          region = region + REGION_W'(take(position, 4, total));
        end else if (take(position, 1, total) == 0) begin
          row = row + ROW_W'(take(position, 6, total));
          region = REGION_W'(take(position, 4, total));
        end else begin
          column = column + COL_W'(take(position, 6, total));
          row = ROW_W'(take(position, 6, total));
          region = REGION_W'(take(position, 4, total));
        end
        hit_map = PIXELS_PER_REGION'(take(position, 4, total));
        tot = '0;
        for (int pixel = 0; pixel < PIXELS_PER_REGION; pixel++) begin
          if (hit_map[pixel]) tot[pixel] = TOT_W'(take(position, 4, total));
        end
        key = (int'(column) * REGIONS_PER_COLUMN + int'(row) * REGIONS_PER_CORE) + int'(region);
        check(position <= total, $sformatf(
              "L1ID %04h record %0d runs past its data blocks", current.header.l1id, index));
        check(key > previous_key, $sformatf(
              "L1ID %04h record %0d out of order", current.header.l1id, index));
        previous_key = key;
        for (int pixel = 0; pixel < PIXELS_PER_REGION; pixel++) begin
          if (!hit_map[pixel]) continue;
          if (item.masks.exists(key) && item.masks[key][pixel]) begin
            found++;
            item.masks[key][pixel] = 1'b0;
            if (tot[pixel] != item.tots[key][pixel]) wrong_tot++;
          end else begin
            extra++;
          end
        end
      end
      check(total >= position && total - position < BLOCK_W, $sformatf(
            "L1ID %04h has %0d data blocks for %0d bits",
            current.header.l1id,
            data_blocks.size(),
            position
            ));

      // HITS NOT READ
      hits += item.hits;
      foreach (item.overflow[key]) begin
        overflow_found += $countones(item.overflow[key] & ~item.masks[key]);
      end
      foreach (item.masks[key]) begin
        pixel_mask_t overflow = item.overflow.exists(key) ? item.overflow[key] : '0;
        pixel_mask_t busy = item.busy.exists(key) ? item.busy[key] : '0;
        int others = $countones(item.masks[key] & ~overflow);
        if (current.header.empty) lost_untagged += $countones(item.masks[key]);
        else lost_tagged += $countones(item.masks[key]);
        overflow_lost += $countones(item.masks[key] & overflow);
        overflow_busy += $countones(item.masks[key] & busy);
        if (trailer.truncated && !current.header.empty) cut += others;
        else readout_lost += others;
      end

      // LOST FLAG
      if (current.header.lost) begin
        if (item.overflow.size() == 0) flagged_complete++;
        if (!item.edge_refused) flagged_unexplained++;
      end else if (item.overflow.size() != 0 && !trailer.truncated) begin
        unflagged_misses++;
        check(0, $sformatf("L1ID %04h of crossing %0d loses hits to overflow without its lost flag",
                           current.header.l1id, item.crossing));
      end
      events_done++;
    endfunction
  endclass

  // RUN SETTINGS
  int unsigned triggers_wanted = 20_000;
  int unsigned rate_milli = 1000;
  int unsigned lanes_wanted = LANES;
  int unsigned first_triggered = FIRST_TRIGGERED;

  // SENSOR
  pixel_field field;
  edge_book book;

  function automatic int region_key(int row, int col);
    return ((col / CORE_SIZE) * CORE_ROWS + row / CORE_SIZE) * REGIONS_PER_CORE +
        4 * ((row % CORE_SIZE) / 2) + (col % CORE_SIZE) / 2;
  endfunction

  function automatic void sensor_step(int n);
    pulse_t edges[$];
    int ends[$];
    int touched[$];
    field.step(n, edges, ends);
    foreach (ends[index]) discriminator[ends[index]/PIXEL_COLS][ends[index]%PIXEL_COLS] = 1'b0;
    foreach (edges[index]) begin
      int row = edges[index].pixel / PIXEL_COLS;
      int col = edges[index].pixel % PIXEL_COLS;
      int key = region_key(row, col);
      discriminator[row][col] = 1'b1;
      if (book.get(n, key).edges == 0) touched.push_back(key);
      book.add(n, key, 2 * (row % 2) + (col % 2), edges[index].length);
    end
    foreach (touched[index]) allocate(n, touched[index]);
    book.forget_before(n - int'(HOLD) - 8);
    forget_entries(n - int'(HOLD) - 8);
  endfunction

  // REGION BUFFERS
  // The buffer rule of tb_perf_buffer, run on the hits the bench puts on
  // every pixel. An entry of a triggered crossing is held from its trigger
  // broadcast until its record crosses the column interface. Its losses are
  // held against the lost-hit counts that the chip gives per column.
  localparam int unsigned REGIONS = CORE_COLS * REGIONS_PER_COLUMN;
  localparam int unsigned LOSS_LAG = (CORE_ROWS + 19) / 8 + 1;  // crossings from edge to count
  localparam int NEVER = 32'h7fff_ffff;

  typedef struct {
    int crossing;
    int free_at;  // first crossing in which the place is free again
    int tag;  // tag of its trigger, -1 before the broadcast
  } buffer_entry_t;

  buffer_entry_t entries[REGIONS][$];
  bit allocated[int][int];  // crossing, region
  bit drain_busy[int][int];  // refused while a triggered entry waited for its read
  bit edge_refused[int];  // crossings with a refused edge in any region
  longint model_lost[CORE_COLS];  // leading edges refused, summed since reset
  longint chip_lost[CORE_COLS];
  longint model_history[LOSS_LAG+1][CORE_COLS];
  longint lost_edges = 0;
  longint busy_edges = 0;
  longint expired_edges = 0;  // the waiting entry was past its expiry
  longint loss_mismatches = 0;

  function automatic bit has_entry(int n, int key);
    return allocated.exists(n) && allocated[n].exists(key);
  endfunction

  function automatic void allocate(int n, int key);
    region_edges_t current = book.get(n, key);
    buffer_entry_t entry;
    int longest = 1;
    bit waiting = 0;
    bit expired = 0;
    buffer_entry_t held[$];
    foreach (entries[key][index]) begin
      if (entries[key][index].free_at > n) held.push_back(entries[key][index]);
    end
    entries[key] = held;
    if (entries[key].size() >= int'(BUFFER_DEPTH)) begin
      int edges = $countones(current.edges);
      foreach (entries[key][index]) begin
        if (entries[key][index].tag < 0) continue;
        waiting = 1;
        if (entries[key][index].crossing + int'(HOLD) <= n) expired = 1;
      end
      model_lost[key/REGIONS_PER_COLUMN] += edges;
      lost_edges += edges;
      edge_refused[n] = 1'b1;
      if (waiting) begin
        busy_edges += edges;
        drain_busy[n][key] = 1'b1;
      end
      if (expired) expired_edges += edges;
      return;
    end
    for (int pixel = 0; pixel < PIXELS_PER_REGION; pixel++) begin
      if (current.edges[pixel] && int'(current.tot[pixel]) > longest) longest = current.tot[pixel];
    end
    entry.crossing = n;
    entry.tag = -1;
    if (book.member(n, key) == "S" && has_entry(n - 1, key)) entry.free_at = n + 1 + longest;
    else entry.free_at = n + int'(HOLD);
    entries[key].push_back(entry);
    allocated[n][key] = 1'b1;
  endfunction

  function automatic void forget_entries(int n);
    int oldest;
    while (allocated.first(oldest) && oldest < n) allocated.delete(oldest);
    while (drain_busy.first(oldest) && oldest < n) drain_busy.delete(oldest);
    while (edge_refused.first(oldest) && oldest < n) edge_refused.delete(oldest);
  endfunction

  // The chip reports a lost edge a few clocks after its crossing, never before.
  function automatic void check_losses(int n);
    for (int column = 0; column < CORE_COLS; column++) begin
      if (chip_lost[column] > model_lost[column]) loss_mismatches++;
      else if (n >= int'(LOSS_LAG) &&
               chip_lost[column] < model_history[(n-LOSS_LAG)%(LOSS_LAG+1)][column])
        loss_mismatches++;
    end
  endfunction

  // Pixels of crossing n after time-walk association, from the sensor model.
  // Hits move back only into an entry the buffer took, so the follower of a
  // refused entry keeps them.
  function automatic void expect_hits(top_event item, int n);
    item.edge_refused = edge_refused.exists(n) || edge_refused.exists(n + 1);
    if (!book.crossings.exists(n)) return;
    foreach (book.crossings[n][region]) begin
      region_edges_t earlier = book.get(n - 1, region);
      region_edges_t current = book.get(n, region);
      region_edges_t later = book.get(n + 1, region);
      pixel_mask_t moved_out = (earlier.over != 0 && has_entry(n - 1, region)) ? current.under : '0;
      pixel_mask_t moved_in = (current.over != 0) ? later.under : '0;
      pixel_mask_t mask = (current.edges & ~moved_out) | moved_in;
      logic [PIXELS_PER_REGION-1:0][TOT_W-1:0] tot = '0;
      if (mask == 0) continue;
      for (int pixel = 0; pixel < PIXELS_PER_REGION; pixel++) begin
        if (mask[pixel]) tot[pixel] = current.edges[pixel] ? current.tot[pixel] : later.tot[pixel];
      end
      item.masks[region] = mask;
      item.tots[region]  = tot;
      item.hits += $countones(mask);
      if (!has_entry(n, region)) begin
        item.overflow[region] = mask;
        if (drain_busy.exists(n) && drain_busy[n].exists(region)) item.busy[region] = mask;
      end else if (moved_in != 0 && !has_entry(n + 1, region)) begin
        item.overflow[region] = moved_in;
        if (drain_busy.exists(n + 1) && drain_busy[n+1].exists(region))
          item.busy[region] = moved_in;
      end
    end
  endfunction

  // COMMAND SOURCE
  localparam logic [7:0] DATA_TYPE[8] = '{
      SYM_DATA_0, SYM_DATA_1, SYM_DATA_2, SYM_DATA_3, SYM_DATA_4, SYM_DATA_5, SYM_DATA_6, SYM_DATA_7
  };
  localparam int unsigned BROADCAST_FIELD = 16;
  // A new lane mode is sent from the second marker on, so in that mode the
  // first trigger frame ends a little after it.
  localparam int unsigned MODE_CROSSING = 4 + (66 * MARKER_PERIOD + 65) / 32;

  top_event all_events[$];
  logic [15:0] commands[$];
  int nibble_index = 0;
  logic [15:0] frame_now = '0;
  int unsigned triggers_sent = 0;
  int unsigned last_arrival = 0;

  function automatic logic [15:0] data_frame(logic [7:0] value);
    return {DATA_TYPE[value[7:5]], DATA_SYMBOL[value[4:0]]};
  endfunction

  function automatic void write_register(logic [7:0] address, logic [15:0] value);
    commands.push_back({SYM_WRREG, DATA_SYMBOL[BROADCAST_FIELD]});
    commands.push_back(data_frame(address));
    commands.push_back(data_frame(value[15:8]));
    commands.push_back(data_frame(value[7:0]));
  endfunction

  function automatic logic [15:0] next_frame(int ending);
    logic [ PATTERN_W-1:0] pattern = '0;
    logic [TRIG_TAG_W-1:0] trigger_tag;
    if (ending - int'(LATENCY) >= int'(first_triggered) && triggers_sent < triggers_wanted) begin
      for (int position = 0; position < 4; position++) begin
        if ($urandom_range(TRIGGER_ODDS - 1) == 0 && triggers_sent < triggers_wanted) begin
          pattern[3-position] = 1'b1;
          triggers_sent++;
        end
      end
    end
    if (pattern == 0) return {SYM_IDLE, SYM_IDLE_DATA};
    trigger_tag = TRIG_TAG_W'($urandom);
    for (int position = 0; position < 4; position++) begin
      if (pattern[3-position]) begin
        top_event item = new();
        item.header = '0;
        item.header.l1id = L1ID_W'(all_events.size());
        item.header.bcid = BCID_W'(ending - int'(LATENCY) + position);
        item.header.trigger_tag = trigger_tag;
        item.header.position = POS_W'(position);
        item.trailer = '0;
        item.arrival = ending;
        item.crossing = ending - int'(LATENCY) + position;
        expect_hits(item, item.crossing);
        all_events.push_back(item);
      end
    end
    last_arrival = ending;
    return {TYPE_SYMBOL[pattern-1], DATA_SYMBOL[trigger_tag]};
  endfunction

  // CROSSINGS
  int crossing = -1;
  int phase = 0;
  logic bx_clk_before = 1'b0;
  link_rx link;

  always @(negedge clk) begin
    if (!rst_n) begin
      cmd_nibble <= '0;
    end else begin
      if (bx_clk && !bx_clk_before) begin
        crossing++;
        phase = 0;
      end else begin
        phase++;
      end
      bx_clk_before = bx_clk;
      if (crossing >= 0 && phase == 0) begin
        check_losses(crossing);
        sensor_step(crossing);
        model_history[crossing%(LOSS_LAG+1)] = model_lost;
      end
      if (crossing >= 0 && phase == 1) begin
        if (nibble_index == 0) begin
          if (crossing < int'(SYNC_FRAMES * 4)) frame_now = {SYM_SYNC, SYM_SYNC_DATA};
          else if (commands.size() != 0) frame_now = commands.pop_front();
          else frame_now = next_frame(crossing + 3);
        end
        cmd_nibble <= frame_now[15-4*nibble_index-:4];
        nibble_index = (nibble_index + 1) % 4;
      end
      if (crossing >= 1 && phase == 4) begin
        for (int lane = 0; lane < LANES; lane++) begin
          for (int bit_index = LANE_WORD_W - 1; bit_index >= 0; bit_index--) begin
            link.lanes[lane].put_bit(lane_word[lane][bit_index]);
          end
        end
      end
    end
  end

  // COLUMN TIMING
  // Observed at the column interface only to calibrate the matrix model of
  // tb_perf_link. Every figure of the run comes from the decoded events.
  // That model queues each column's words in broadcast order and offers
  // record i of a tag MODEL_DELAY + i clocks after its broadcast, one word per
  // clock, with the token after the last record. Each RTL token is held
  // against the clock at which the model would have sent it.
  localparam int unsigned MODEL_DELAY = BCAST_LATENCY + TOKEN_DELAY + 2 * CORE_ROWS;
  longint broadcast_at[MAX_TAGS];
  longint model_free[CORE_COLS];  // first clock the model column can send again
  longint model_tokens = 0;
  longint model_late = 0;  // tokens after the model's
  longint model_latest = 0;  // largest lateness over all tokens
  int column_records[MAX_TAGS][CORE_COLS];
  longint first_at[MAX_TAGS][CORE_COLS];
  longint token_count[MAX_COLUMN_RECORDS+1];
  longint token_sum[MAX_COLUMN_RECORDS+1];
  longint token_max[MAX_COLUMN_RECORDS+1];
  longint first_sum[MAX_COLUMN_RECORDS+1];
  longint column_stalls = 0;
  logic trig_before = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (u_dut.bcast.trig_valid && !trig_before) begin
        broadcast_at[u_dut.bcast.trig_tag] = cycle;
        for (int column = 0; column < CORE_COLS; column++) begin
          column_records[u_dut.bcast.trig_tag][column] = 0;
        end
      end
      trig_before <= u_dut.bcast.trig_valid;
      for (int column = 0; column < CORE_COLS; column++) begin
        if (u_dut.col_valid[column] && !u_dut.col_ready[column]) column_stalls++;
        if (u_dut.col_valid[column] && u_dut.col_ready[column]) begin
          col_word_t word;
          int records;
          longint delay;
          word = u_dut.col_word[column];
          records = column_records[word.tag][column];
          delay = cycle - broadcast_at[word.tag];
          if (!word.token) begin
            if (records == 0) first_at[word.tag][column] = delay;
            column_records[word.tag][column]++;
          end else begin
            longint model_at;
            model_at = broadcast_at[word.tag] + MODEL_DELAY;
            if (model_free[column] > model_at) model_at = model_free[column];
            model_at += records;
            model_free[column] = model_at + 1;
            if (model_tokens == 0 || cycle - model_at > model_latest)
              model_latest = cycle - model_at;
            if (cycle > model_at) model_late++;
            model_tokens++;
            if (records > int'(MAX_COLUMN_RECORDS)) records = MAX_COLUMN_RECORDS;
            token_count[records]++;
            token_sum[records] += delay;
            if (delay > token_max[records]) token_max[records] = delay;
            if (records != 0) first_sum[records] += first_at[word.tag][column];
          end
        end
      end
    end
  end

  // TRIGGERS AND READS SEEN BY THE REGION BUFFERS
  // A broadcast names its crossing by stamp. The stamp offset is taken from
  // the first broadcast, and each later one must match a later event.
  int next_broadcast = 0;
  int stamp_offset = -1;
  longint unmatched_broadcasts = 0;

  function automatic int stamp_distance(int n, int stamp);
    return ((n - stamp) % (1 << STAMP_W) + (1 << STAMP_W)) % (1 << STAMP_W);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int column = 0; column < CORE_COLS; column++) begin
        chip_lost[column] += u_dut.col_lost[column];
      end
      if (u_dut.bcast.trig_valid && !trig_before) begin
        automatic int stamp = int'(u_dut.bcast.trig_stamp);
        automatic int tag = int'(u_dut.bcast.trig_tag);
        automatic int first = next_broadcast;
        if (stamp_offset < 0 && next_broadcast < all_events.size())
          stamp_offset = stamp_distance(all_events[next_broadcast].crossing, stamp);
        while (next_broadcast < all_events.size() && next_broadcast < first + 8 &&
               stamp_distance(all_events[next_broadcast].crossing, stamp) != stamp_offset)
          next_broadcast++;
        if (next_broadcast >= all_events.size() || next_broadcast >= first + 8) begin
          unmatched_broadcasts++;
          next_broadcast = first;
        end else begin
          automatic int triggered = all_events[next_broadcast].crossing;
          if (allocated.exists(triggered)) begin
            foreach (allocated[triggered][key]) begin
              foreach (entries[key][index]) begin
                if (entries[key][index].crossing == triggered &&
                    entries[key][index].free_at > crossing) begin
                  entries[key][index].tag = tag;
                  entries[key][index].free_at = NEVER;
                end
              end
            end
          end
          next_broadcast++;
        end
      end
      for (int column = 0; column < CORE_COLS; column++) begin
        if (u_dut.col_valid[column] && u_dut.col_ready[column] && !u_dut.col_word[column].token)
        begin
          automatic col_word_t word = u_dut.col_word[column];
          automatic int key = (column * int'(CORE_ROWS) + int'(word.core_row)) * REGIONS_PER_CORE +
              int'(word.region);
          foreach (entries[key][index]) begin
            if (entries[key][index].tag == int'(word.tag) && entries[key][index].free_at == NEVER)
              entries[key][index].free_at = crossing;
          end
        end
      end
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > longint'(first_triggered + LATENCY + triggers_wanted * TRIGGER_ODDS * 2 + 20_000) *
        PHASES)
      $fatal(1, "watchdog expired");
  end

  // RESULTS
  initial begin
    top_checker scoreboard;
    longint latency_ns[$];
    int trailers = 0;
    longint busy = 0;
    longint capacity = 0;
    int first_slot;
    int last_slot = 0;
    int slots = 0;
    int other_slots = 0;  // with a lane count other than the one written
    string lane_word;
    real fraction;
    real inefficiency;
    longint lost;
    longint chip_total = 0;

    void'($value$plusargs("triggers=%d", triggers_wanted));
    void'($value$plusargs("rate_milli=%d", rate_milli));
    void'($value$plusargs("lanes=%d", lanes_wanted));
    case (lanes_wanted)
      1: lane_word = "one";
      2: lane_word = "two";
      4: lane_word = "four";
      default: $fatal(1, "FAIL +lanes=%0d is not 1, 2 or 4", lanes_wanted);
    endcase
    if (lanes_wanted != LANES) begin
      write_register(REG_LINK, (lanes_wanted == 1) ? LANES_ONE : LANES_TWO);
      if (first_triggered + LATENCY < MODE_CROSSING) first_triggered = MODE_CROSSING - LATENCY;
    end
    field = new(PIXEL_ROWS, PIXEL_COLS, real'(rate_milli) / 1000.0);
    book  = new();
    link  = new(MARKER_PERIOD);
    for (int lane = 0; lane < LANES; lane++) link.lanes[lane] = new($sformatf("lane %0d", lane), 1);
    cmd_nibble = '0;
    discriminator = '0;
    // A falling edge applies the asynchronous reset before the first clock.
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (triggers_sent == triggers_wanted);
    wait (crossing == int'(last_arrival + DRAIN_CROSSINGS));

    // DECODE THE LINK
    link.merge();
    scoreboard = new();
    scoreboard.chip_id = CHIP_ID;
    scoreboard.lost_counted = 1'b1;
    foreach (all_events[index]) scoreboard.expected.push_back(all_events[index]);
    foreach (link.merged[index]) begin
      block_t block;
      block = link.merged[index];
      scoreboard.take_block(block);
      if (block.control && block.payload[63:56] == BLK_TRAILER && trailers < all_events.size())
      begin
        int trailer_slot;
        int sent_crossing;
        trailer_slot  = int'(link.slot_of_merged[index]);
        sent_crossing = 1 + (66 * trailer_slot + 65) / 32;
        latency_ns.push_back(
            longint'(real'(sent_crossing - all_events[trailers].arrival) * CROSSING_NS));
        last_slot = trailer_slot;
        trailers++;
      end
    end
    scoreboard.finish();
    foreach (chip_lost[column]) chip_total += chip_lost[column];

    // LOAD BETWEEN THE FIRST TRIGGER AND THE LAST TRAILER
    first_slot = (all_events[0].arrival * 32 + 65) / 66;
    for (int slot = first_slot; slot <= last_slot && slot < link.slot_active.size(); slot++) begin
      if (link.slot_active[slot] != lanes_wanted) other_slots++;
      capacity += link.slot_active[slot];
      slots++;
      if (!link.slot_marker[slot]) busy += link.slot_active[slot] - link.slot_idle[slot];
    end
    fraction = (capacity == 0) ? 0.0 : real'(busy) / real'(capacity);
    lost = scoreboard.lost_tagged + scoreboard.lost_untagged;
    inefficiency = (scoreboard.hits == 0) ? 1.0 : real'(lost) / real'(scoreboard.hits);

    $write("perf top rows %0d cols %0d rate_milli %0d triggers %0d events %0d", CORE_ROWS,
           CORE_COLS, rate_milli, triggers_sent, trailers);
    $display(" crossings %0d clocks %0d", last_arrival - all_events[0].arrival + 1, cycle);
    $write("perf hits %0d found %0d lost %0d lost_tagged %0d lost_untagged %0d", scoreboard.hits,
           scoreboard.found, lost, scoreboard.lost_tagged, scoreboard.lost_untagged);
    $display(" extra %0d wrong_tot %0d", scoreboard.extra, scoreboard.wrong_tot);
    $display("perf inefficiency %.7f", inefficiency);
    $write("perf flags untagged %0d coalesced %0d truncated %0d", scoreboard.untagged_events,
           scoreboard.coalesced_events, scoreboard.flag_counts[0]);
    $display(" duplicate %0d timeout %0d stale %0d tag_error %0d", scoreboard.flag_counts[1],
             scoreboard.flag_counts[2], scoreboard.flag_counts[3], scoreboard.flag_counts[4]);
    $display("perf payload %.4f of %s-lane capacity (%0d blocks in %0d slots)", fraction,
             lane_word, busy, slots);
    $display("perf latency_ns p50 %.0f p999 %.0f max %.0f", percentile(latency_ns, 0.5),
             percentile(latency_ns, 0.999), percentile(latency_ns, 1.0));
    $display("perf latency_hist%s", histogram(latency_ns));
    $display("perf column_stalls %0d", column_stalls);
    $write("perf overflow lost %0d drain_busy %0d found %0d", scoreboard.overflow_lost,
           scoreboard.overflow_busy, scoreboard.overflow_found);
    $display(" readout_lost %0d cut %0d", scoreboard.readout_lost, scoreboard.cut);
    $write("perf region_loss edges %0d chip %0d drain_busy %0d expired %0d", lost_edges,
           chip_total, busy_edges, expired_edges);
    $display(" mismatches %0d unmatched %0d", loss_mismatches, unmatched_broadcasts);
    $display("perf lost_flag events %0d unflagged_misses %0d complete %0d unexplained %0d",
             scoreboard.lost_events, scoreboard.unflagged_misses, scoreboard.flagged_complete,
             scoreboard.flagged_unexplained);
    if (model_tokens != 0) begin
      $display("perf column_model delay %0d tokens %0d late %0d latest %0d", MODEL_DELAY,
               model_tokens, model_late, model_latest);
    end
    for (int records = 0; records <= int'(MAX_COLUMN_RECORDS); records++) begin
      if (token_count[records] == 0) continue;
      $display("perf column_token records %0d tokens %0d mean %.2f max %0d first_mean %.2f",
               records, token_count[records],
               real'(token_sum[records]) / real'(token_count[records]), token_max[records],
               real'(first_sum[records]) / real'(token_count[records]));
    end
    link.check(link.errors == 0 && trailers == all_events.size(), $sformatf(
               "%0d trailers for %0d events", trailers, all_events.size()));
    link.check(other_slots == 0, $sformatf(
               "%0d of %0d slots after the first trigger not on %0d lanes", other_slots, slots,
               lanes_wanted));
    scoreboard.report();
    if (scoreboard.hits == 0 || trailers == 0) $display("FAIL nothing checked");
    else if (scoreboard.errors == 0 && link.errors == 0 && link.lanes[0].errors == 0 &&
             link.lanes[1].errors == 0 && link.lanes[2].errors == 0 &&
             link.lanes[3].errors == 0 && scoreboard.extra == 0 && scoreboard.wrong_tot == 0)
      $display("TEST PASSED");
    $finish;
  end

endmodule
