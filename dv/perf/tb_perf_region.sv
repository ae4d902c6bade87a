// Buffer overflow of RTL pixel regions fed by the cluster source on a torus.
`timescale 1ns / 1ps

module tb_perf_region;
  import omr_pkg::*;
  import omr_perf_pkg::*;

  parameter int unsigned BUFFER_DEPTH = 8;
  parameter int unsigned ROWS = 16;  // pixel torus
  parameter int unsigned COLS = 32;

  localparam int unsigned REGIONS = ROWS * COLS / PIXELS_PER_REGION;
  localparam int unsigned REGION_COLS = COLS / 2;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;

  always #5 clk = ~clk;

  // DESIGN UNDER TEST
  bcast_t                                      bcast;
  logic   [REGIONS-1:0][PIXELS_PER_REGION-1:0] discriminator;
  logic   [REGIONS-1:0][                  2:0] lost;

  for (genvar region = 0; region < REGIONS; region++) begin : g_region
    omr_pixel_region #(
        .BUFFER_DEPTH(BUFFER_DEPTH)
    ) u_region (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .bcast_i        (bcast),
        .discriminator_i(discriminator[region]),
        .enable_i       ('1),
        .read_tag_i     ('0),
        .read_active_i  (1'b0),
        .tagged_o       (),
        .readable_o     (),
        .hit_map_o      (),
        .tot_o          (),
        .read_i         (1'b0),
        .lost_o         (lost[region]),
        .loss_o         (),
        .match_o        (),
        .match_tag_o    ()
    );
  end

  // RUN SETTINGS
  int unsigned rate_milli = 1000;
  int unsigned crossings = 200_000;
  int unsigned warmup = 1500;
  pixel_field  field;
  edge_book    book;

  // TALLIES
  longint entries = 0;
  longint hits = 0;
  longint lost_entries = 0;
  longint lost_hits = 0;
  longint mismatched = 0;
  longint checks = 0;
  localparam int unsigned HISTORY = 4;  // crossings of leading edges kept per region
  localparam int unsigned LAGS = 32;  // crossings, longer than any pulse and its dead time
  localparam int unsigned SPAN = HOLD - 1;  // strobes an entry is held
  localparam int unsigned BATCHES = 10;
  int edge_crossing[REGIONS][HISTORY];
  int edge_count[REGIONS][HISTORY];
  longint members[byte];
  longint lost_members[byte];
  longint lag_pairs[1:LAGS];  // held entries of one region this many crossings apart
  int recent_held[REGIONS][$];
  int window_held[REGIONS][$];  // held entries of the last SPAN crossings
  longint occupancy_samples = 0;
  longint occupancy_sum = 0;
  longint occupancy_squares = 0;
  longint batch_entries[BATCHES];
  longint batch_lost[BATCHES];

  // BUFFER RULE
  // The rule of the specification, applied to the entries of the cluster
  // source, so that every RTL loss can be matched to a rule loss.
  int rule_release[REGIONS][$];
  int rule_opened[REGIONS];
  int rule_lost_at[REGIONS][HISTORY];
  longint rule_lost = 0;
  longint both_lost = 0;

  function automatic int region_of(int pixel);
    int row = pixel / COLS;
    int col = pixel % COLS;
    return (row / 2) * REGION_COLS + col / 2;
  endfunction

  function automatic int pixel_in_region(int pixel);
    int row = pixel / COLS;
    int col = pixel % COLS;
    return 2 * (row % 2) + (col % 2);
  endfunction

  // An emptied follower leaves once its own pulses and the large hit before
  // it are known, which is the crossing after the longest of them ends.
  function automatic void rule_step(int n, int region, byte kind);
    int held = 0;
    int longest = 1;
    region_edges_t current = book.get(n, region);
    foreach (rule_release[region][index]) begin
      if (rule_release[region][index] > n) begin
        rule_release[region][held] = rule_release[region][index];
        held++;
      end
    end
    while (rule_release[region].size() > held) void'(rule_release[region].pop_back());
    if (held >= int'(BUFFER_DEPTH)) begin
      rule_lost_at[region][n%HISTORY] = n;
      if (counted(n)) rule_lost++;
      return;
    end
    for (int pixel = 0; pixel < PIXELS_PER_REGION; pixel++) begin
      if (current.edges[pixel] && int'(current.tot[pixel]) > longest) longest = current.tot[pixel];
    end
    rule_release[region].push_back(
        (kind == "S" && rule_opened[region] == n - 1) ? n + 1 + longest : n + int'(HOLD));
    rule_opened[region] = n;
  endfunction

  function automatic bit counted(int n);
    return n >= int'(warmup) && n < int'(warmup + crossings);
  endfunction

  function automatic int batch_of(int n);
    return int'(longint'(n - int'(warmup)) * BATCHES / crossings);
  endfunction

  // Occupancy of an unlimited buffer, sampled after every strobe, gives the
  // peakedness over a whole hold without the lag cut-off.
  function automatic void sample_occupancy(int n);
    for (int region = 0; region < REGIONS; region++) begin
      while (window_held[region].size() != 0 && window_held[region][0] <= n - int'(SPAN)) begin
        void'(window_held[region].pop_front());
      end
      if (counted(n)) begin
        occupancy_samples++;
        occupancy_sum += window_held[region].size();
        occupancy_squares += window_held[region].size() * window_held[region].size();
      end
    end
  endfunction

  function automatic void count_lags(int n, int region);
    while (recent_held[region].size() != 0 && recent_held[region][0] < n - int'(LAGS)) begin
      void'(recent_held[region].pop_front());
    end
    if (counted(n)) begin
      foreach (recent_held[region][index]) lag_pairs[n-recent_held[region][index]]++;
    end
    recent_held[region].push_back(n);
  endfunction

  // CROSSING STEP
  function automatic void crossing_step(int n);
    pulse_t edges[$];
    int ends[$];
    int touched[$];
    field.step(n, edges, ends);
    foreach (ends[index]) begin
      discriminator[region_of(ends[index])][pixel_in_region(ends[index])] = 1'b0;
    end
    foreach (edges[index]) begin
      int region = region_of(edges[index].pixel);
      int pixel = pixel_in_region(edges[index].pixel);
      discriminator[region][pixel] = 1'b1;
      if (book.get(n, region).edges == 0) touched.push_back(region);
      book.add(n, region, pixel, edges[index].length);
    end
    foreach (touched[index]) begin
      int  region = touched[index];
      byte kind = book.member(n, region);
      int  count = $countones(book.get(n, region).edges);
      rule_step(n, region, kind);
      if (kind != "S") begin
        count_lags(n, region);
        window_held[region].push_back(n);
      end
      edge_crossing[region][n%HISTORY] = n;
      edge_count[region][n%HISTORY] = count;
      if (counted(n)) begin
        entries++;
        hits += count;
        members[kind]++;
        batch_entries[batch_of(n)]++;
      end
    end
    sample_occupancy(n);
    book.forget_before(n - 2);
  endfunction

  // STIMULUS
  always @(negedge clk) begin
    int n;
    int phase;
    n = int'(cycle / PHASES);
    phase = int'(cycle % PHASES);
    bcast.bx_strobe <= 1'b0;
    bcast.sample_strobe <= 1'b0;
    bcast.expire_valid <= 1'b0;
    if (rst_n) begin
      if (phase == 0) crossing_step(n);
      if (phase == int'(SAMPLE_PHASE)) bcast.sample_strobe <= 1'b1;
      if (phase == 3) begin
        bcast.expire_valid <= 1'b1;
        bcast.expire_stamp <= STAMP_W'(n - int'(HOLD));
      end
      if (phase == PHASES - 1) begin
        bcast.bx_strobe <= 1'b1;
        bcast.bx_stamp  <= STAMP_W'(n);
      end
    end
  end

  // LOSSES
  // Every leading edge of a crossing shares one entry, so a loss must take
  // all of them at once. A loss shows within a crossing of its strobe, so it
  // belongs to the crossing before the current one.
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      for (int region = 0; region < REGIONS; region++) begin
        if (lost[region] != 0) begin
          int n;
          int count;
          n = int'(cycle / PHASES) - 1;
          count = (edge_crossing[region][n%HISTORY] == n) ? edge_count[region][n%HISTORY] : 0;
          if (counted(n)) begin
            lost_members[book.member(n, region)]++;
            lost_entries++;
            batch_lost[batch_of(n)]++;
            if (rule_lost_at[region][n%HISTORY] == n) both_lost++;
            lost_hits += lost[region];
            checks++;
            if (int'(lost[region]) != count) begin
              mismatched++;
              if (mismatched <= 10)
                $display(
                    "FAIL region %0d lost %0d hits in crossing %0d, which had %0d",
                    region,
                    lost[region],
                    n,
                    count
                );
            end
          end
        end
      end
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > longint'(crossings + warmup + 100) * PHASES) $fatal(1, "watchdog expired");
  end

  initial begin
    void'($value$plusargs("rate_milli=%d", rate_milli));
    void'($value$plusargs("crossings=%d", crossings));
    field = new(ROWS, COLS, real'(rate_milli) / 1000.0);
    book = new();
    bcast = '0;
    bcast.tot_limit = TOT_W'(TOT_LIMIT);
    bcast.tw_enable = 1'b1;
    bcast.tw_threshold = TOT_W'(TW_THRESHOLD);
    discriminator = '0;
    foreach (edge_crossing[region, index]) edge_crossing[region][index] = -1;
    foreach (rule_lost_at[region, index]) rule_lost_at[region][index] = -1;
    foreach (rule_opened[region]) rule_opened[region] = -10;
    foreach (lag_pairs[lag]) lag_pairs[lag] = 0;
    foreach (batch_entries[batch]) batch_entries[batch] = 0;
    foreach (batch_lost[batch]) batch_lost[batch] = 0;
    // A falling edge applies the asynchronous reset before the first clock.
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (cycle == longint'(crossings + warmup) * PHASES);
    repeat (4 * PHASES) @(posedge clk);

    $display("perf region depth %0d regions %0d crossings %0d rate_milli %0d hold %0d",
             BUFFER_DEPTH, REGIONS, crossings, rate_milli, HOLD);
    foreach (members[kind]) begin
      $display("perf members %s entries %0d lost %0d", string'(kind), members[kind],
               lost_members.exists(kind) ? lost_members[kind] : 0);
    end
    $display("perf entries %0d lost_entries %0d hits %0d lost_hits %0d busy_drops %0d", entries,
             lost_entries, hits, lost_hits, field.busy_drops);
    $write("perf lags");
    foreach (lag_pairs[lag]) $write(" %0d", lag_pairs[lag]);
    $write("\n");
    $display("perf rule lost %0d matched %0d", rule_lost, both_lost);
    $display("perf occupancy samples %0d sum %0d squares %0d", occupancy_samples, occupancy_sum,
             occupancy_squares);
    $write("perf batch_entries");
    foreach (batch_entries[batch]) $write(" %0d", batch_entries[batch]);
    $write("\nperf batch_lost");
    foreach (batch_lost[batch]) $write(" %0d", batch_lost[batch]);
    $write("\n");
    $display("perf overflow entries %.5f hits %.5f", real'(lost_entries) / real'(entries),
             real'(lost_hits) / real'(hits));
    if (rule_lost != lost_entries || both_lost != lost_entries) begin
      $display("FAIL the RTL lost %0d entries, the buffer rule %0d, %0d of them in both",
               lost_entries, rule_lost, both_lost);
    end
    if (entries == 0 || checks == 0 && rate_milli >= 2000) $display("FAIL nothing measured");
    else if (mismatched == 0 && rule_lost == lost_entries && both_lost == lost_entries)
      $display("TEST PASSED");
    $finish;
  end

endmodule
