// Link load and trigger latency of the full-size periphery behind a column-interface matrix model.
`timescale 1ns / 1ps

module tb_perf_link;
  import omr_pkg::*;
  import omr_symbols_pkg::*;
  import omr_perf_pkg::*;
  import fmt_tb_pkg::*;
  import lane_rx_pkg::*;
  import omr_perf_link_pkg::*;

  parameter int unsigned CORE_ROWS = 48;
  parameter int unsigned CORE_COLS = 56;
  parameter int unsigned NUM_TAGS = 32;

  localparam int unsigned PIXEL_ROWS = CORE_ROWS * CORE_SIZE;
  localparam int unsigned PIXEL_COLS = CORE_COLS * CORE_SIZE;
  localparam int unsigned REGIONS_PER_COLUMN = CORE_ROWS * REGIONS_PER_CORE;
  localparam logic [CHIP_ID_W-1:0] CHIP_ID = 3'd5;
  localparam int unsigned SYNC_FRAMES = 16;
  localparam int unsigned FIRST_TRIGGERED = 600;  // crossing
  localparam int unsigned DRAIN_CROSSINGS = 4000;
  localparam int unsigned MARKER_PERIOD = 1024;  // LINK register reset value
  localparam real CROSSING_NS = 25.0;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;

  always #5 clk = ~clk;

  // DESIGN UNDER TEST
  logic      [          3:0]                  cmd_nibble;
  logic                                       bx_clk;
  logic      [    LANES-1:0][LANE_WORD_W-1:0] lane_word;
  bcast_t                                     bcast;
  logic      [CORE_COLS-1:0]                  col_valid;
  col_word_t [CORE_COLS-1:0]                  col_word;
  logic      [CORE_COLS-1:0]                  col_ready;

  omr_periphery #(
      .CORE_ROWS  (CORE_ROWS),
      .CORE_COLS  (CORE_COLS),
      .NUM_TAGS   (NUM_TAGS),
      .MAX_LATENCY(LATENCY)
  ) u_periphery (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .chip_id_i       (CHIP_ID),
      .cmd_nibble_i    (cmd_nibble),
      .bx_clk_o        (bx_clk),
      .lane_word_o     (lane_word),
      .cal_inject_o    (),
      .cal_fine_delay_o(),
      .adc_select_o    (),
      .adc_start_o     (),
      .adc_valid_i     (1'b0),
      .adc_data_i      ('0),
      .bcast_o         (bcast),
      .col_valid_i     (col_valid),
      .col_word_i      (col_word),
      .col_ready_o     (col_ready),
      .col_lost_i      ('0),
      .lost_i          (1'b0),
      .pixcfg_rsp_i    ('0),
      .matrix_seu_i    (1'b0)
  );

  // EVENTS
  class perf_event extends fmt_event;
    int arrival;  // crossing in which the trigger frame ended
    int crossing;  // triggered crossing
  endclass

  // RUN SETTINGS
  int unsigned        triggers_wanted = 20_000;
  int unsigned        rate_milli = 1000;
  int unsigned        column_delay = BCAST_LATENCY + TOKEN_DELAY + 2 * CORE_ROWS;  // clocks

  // COMMAND SOURCE
  perf_event          all_events                                                            [$];
  perf_event          unbroadcast                                                           [$];
  int                 nibble_index = 0;
  logic        [15:0] frame_now = '0;
  int unsigned        triggers_sent = 0;
  int unsigned        last_arrival = 0;

  function automatic logic [15:0] next_frame(int ending);
    logic [PATTERN_W-1:0] pattern = '0;
    if (ending - int'(LATENCY) >= int'(FIRST_TRIGGERED) && triggers_sent < triggers_wanted) begin
      for (int position = 0; position < 4; position++) begin
        if ($urandom_range(TRIGGER_ODDS - 1) == 0 && triggers_sent < triggers_wanted) begin
          pattern[3-position] = 1'b1;
          triggers_sent++;
        end
      end
    end
    if (pattern == 0) return {SYM_IDLE, 8'hE4};
    begin
      logic [TRIG_TAG_W-1:0] trigger_tag = TRIG_TAG_W'($urandom);
      for (int position = 0; position < 4; position++) begin
        if (pattern[3-position]) begin
          perf_event item = new();
          item.header = '0;
          item.header.l1id = L1ID_W'(all_events.size());
          item.header.bcid = BCID_W'(ending - int'(LATENCY) + position);
          item.header.trigger_tag = trigger_tag;
          item.header.position = POS_W'(position);
          item.trailer = '0;
          item.arrival = ending;
          item.crossing = ending - int'(LATENCY) + position;
          all_events.push_back(item);
          unbroadcast.push_back(item);
        end
      end
      last_arrival = ending;
      return {TYPE_SYMBOL[pattern-1], DATA_SYMBOL[trigger_tag]};
    end
  endfunction

  // MATRIX MODEL
  typedef struct {
    longint    ready_at;
    col_word_t word;
  } column_item_t;

  column_item_t columns               [CORE_COLS] [$];
  bit           presenting            [CORE_COLS];
  int unsigned  waiting_columns = 0;
  longint       stalled_clocks = 0;
  edge_book     book;
  real          clusters_per_crossing;
  longint       records_made = 0;

  function automatic void add_clusters(int n);
    cluster_pixel_t pixels[$];
    repeat (poisson(
        clusters_per_crossing
    )) begin
      make_cluster(PIXEL_ROWS, PIXEL_COLS, pixels);
      foreach (pixels[index]) begin
        int row = pixels[index].row;
        int col = pixels[index].col;
        int region = ((col / CORE_SIZE) * CORE_ROWS + row / CORE_SIZE) * REGIONS_PER_CORE +
            4 * ((row % CORE_SIZE) / 2) + (col % CORE_SIZE) / 2;
        book.add(n + int'(pixels[index].walked), region, 2 * (row % 2) + (col % 2),
                 pixels[index].length);
      end
    end
  endfunction

  // Hits of a triggered crossing are drawn when its broadcast is seen. The
  // clusters of the crossing before it supply the late neighbours.
  function automatic void serve_trigger(perf_event item, int unsigned tag, longint seen);
    int regions[$];
    int count[CORE_COLS];
    book = new();
    add_clusters(item.crossing - 1);
    add_clusters(item.crossing);
    if (book.crossings.exists(item.crossing)) begin
      foreach (book.crossings[item.crossing][region]) regions.push_back(region);
    end
    if (book.crossings.exists(item.crossing - 1)) begin
      foreach (book.crossings[item.crossing-1][region]) begin
        if (book.get(item.crossing, region).edges == 0) regions.push_back(region);
      end
    end
    regions.sort();
    foreach (count[column]) count[column] = 0;
    foreach (regions[index]) begin
      int region = regions[index];
      pixel_mask_t mask = book.expected(item.crossing, region);
      region_edges_t current = book.get(item.crossing, region);
      region_edges_t later = book.get(item.crossing + 1, region);
      pix_record_t record;
      col_word_t word;
      int column = region / REGIONS_PER_COLUMN;
      if (mask == 0) continue;
      record.column   = COL_W'(column);
      record.core_row = ROW_W'((region % REGIONS_PER_COLUMN) / REGIONS_PER_CORE);
      record.region   = REGION_W'(region % REGIONS_PER_CORE);
      record.hit_map  = mask;
      for (int pixel = 0; pixel < PIXELS_PER_REGION; pixel++) begin
        record.tot[pixel] = !mask[pixel] ? '0 : current.edges[pixel] ? current.tot[pixel] :
            later.tot[pixel];
      end
      item.records.push_back(record);
      word = '0;
      word.tag = TAG_W'(tag);
      word.core_row = record.core_row;
      word.region = record.region;
      word.hit_map = record.hit_map;
      word.tot = record.tot;
      columns[column].push_back('{ready_at: seen + column_delay + count[column], word: word});
      count[column]++;
      records_made++;
    end
    item.trailer.count = COUNT_W'(item.records.size());
    for (int column = 0; column < CORE_COLS; column++) begin
      col_word_t token = '0;
      token.token = 1'b1;
      token.tag   = TAG_W'(tag);
      columns[column].push_back('{ready_at: seen + column_delay + count[column], word: token});
    end
  endfunction

  function automatic void take_broadcast(logic [STAMP_W-1:0] stamp, int unsigned tag);
    while (unbroadcast.size() != 0) begin
      perf_event item = unbroadcast.pop_front();
      if (STAMP_W'(item.crossing) == stamp) begin
        serve_trigger(item, tag, cycle);
        return;
      end
      item.header.empty = 1'b1;
    end
    $display("FAIL broadcast of stamp %0d with no triggered crossing waiting", stamp);
  endfunction

  // CROSSINGS
  int     crossing = -1;
  int     phase = 0;
  logic   bx_clk_before = 1'b0;
  lane_rx lane_rxs             [LANES];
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
      if (crossing >= 0 && phase == 1) begin
        if (nibble_index == 0) begin
          frame_now = (crossing < int'(SYNC_FRAMES * 4)) ? {SYM_SYNC, 8'hE2} :
              next_frame(crossing + 3);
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

  // COLUMN INTERFACE
  // A broadcast held for more than one clock is one trigger.
  logic trig_before = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (bcast.trig_valid && !trig_before) take_broadcast(bcast.trig_stamp, bcast.trig_tag);
      trig_before <= bcast.trig_valid;
      for (int column = 0; column < CORE_COLS; column++) begin
        if (presenting[column]) begin
          if (col_ready[column]) begin
            void'(columns[column].pop_front());
            presenting[column] = 0;
          end else begin
            stalled_clocks++;
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    for (int column = 0; column < CORE_COLS; column++) begin
      if (!presenting[column] && columns[column].size() != 0 &&
          columns[column][0].ready_at <= cycle) begin
        presenting[column] = 1;
        col_word[column] <= columns[column][0].word;
      end
      col_valid[column] <= presenting[column];
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > longint'(triggers_wanted * TRIGGER_ODDS * 2 + 20_000) * PHASES)
      $fatal(1, "watchdog expired");
  end

  // RESULTS
  initial begin
    perf_checker scoreboard;
    longint latency_ns[$];
    int trailers = 0;
    longint busy = 0;
    longint capacity = 0;
    int first_slot;
    int last_slot = 0;
    int truncated = 0;
    real fraction;

    void'($value$plusargs("triggers=%d", triggers_wanted));
    void'($value$plusargs("rate_milli=%d", rate_milli));
    void'($value$plusargs("column_delay=%d", column_delay));
    clusters_per_crossing = real'(rate_milli) / 1000.0 * HITS_PER_PIXEL * PIXEL_ROWS * PIXEL_COLS /
        MEAN_CLUSTER;
    link = new(MARKER_PERIOD);
    for (int lane = 0; lane < LANES; lane++) link.lanes[lane] = new($sformatf("lane %0d", lane), 1);
    col_valid  = '0;
    col_word   = '0;
    cmd_nibble = '0;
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
    scoreboard.empty_known = 1'b1;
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
    truncated  = scoreboard.flag_counts[0];

    // LOAD BETWEEN THE FIRST TRIGGER AND THE LAST TRAILER
    first_slot = (all_events[0].arrival * 32 + 65) / 66;
    for (int slot = first_slot; slot <= last_slot && slot < link.slot_active.size(); slot++) begin
      capacity += LANES;
      if (!link.slot_marker[slot]) busy += link.slot_active[slot] - link.slot_idle[slot];
    end
    fraction = (capacity == 0) ? 0.0 : real'(busy) / real'(capacity);

    $display("perf link rate_milli %0d triggers %0d events %0d crossings %0d column_delay %0d",
             rate_milli, triggers_sent, trailers, last_arrival - all_events[0].arrival + 1,
             column_delay);
    $display("perf records %0d empty %0d coalesced %0d truncated %0d stalled_clocks %0d",
             records_made, scoreboard.untagged_events, scoreboard.coalesced_events, truncated,
             stalled_clocks);
    $display("perf payload %.4f of four-lane capacity (%0d blocks in %0d slots)", fraction, busy,
             capacity / LANES);
    $display("perf latency_ns p50 %.0f p999 %.0f max %.0f", percentile(latency_ns, 0.5),
             percentile(latency_ns, 0.999), percentile(latency_ns, 1.0));
    $display("perf latency_hist%s", histogram(latency_ns));
    link.check(link.errors == 0 && trailers == all_events.size(), $sformatf(
               "%0d trailers for %0d events", trailers, all_events.size()));
    scoreboard.report();
    if (scoreboard.checks == 0 || trailers == 0) $display("FAIL nothing checked");
    else if (scoreboard.errors == 0 && link.errors == 0 && link.lanes[0].errors == 0 &&
             link.lanes[1].errors == 0 && link.lanes[2].errors == 0 &&
             link.lanes[3].errors == 0)
      $display("TEST PASSED");
    $finish;
  end

endmodule
