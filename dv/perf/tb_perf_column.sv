// Inefficiency of a full-height RTL column under random triggers at the design point.
`timescale 1ns / 1ps

module tb_perf_column;
  import omr_pkg::*;
  import omr_perf_pkg::*;

  parameter int unsigned CORE_ROWS = 48;
  parameter int unsigned BUFFER_DEPTH = 8;
  parameter int unsigned NUM_TAGS = 32;

  localparam int unsigned PIXEL_ROWS = CORE_ROWS * CORE_SIZE;
  localparam int unsigned TRIGGER_DELAY = LATENCY + 4;  // crossings from a hit to its broadcast

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;

  always #5 clk = ~clk;

  // DESIGN UNDER TEST
  bcast_t                                    bcast;
  logic      [PIXEL_ROWS-1:0][CORE_SIZE-1:0] discriminator;
  logic                                      col_valid;
  col_word_t                                 col_word;
  logic                                      col_ready;
  logic      [    LOSS_W-1:0]                col_lost;

  omr_column #(
      .CORE_ROWS   (CORE_ROWS),
      .BUFFER_DEPTH(BUFFER_DEPTH),
      .NUM_TAGS    (NUM_TAGS)
  ) u_column (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .bcast_i        (bcast),
      .discriminator_i(discriminator),
      .pixel_analog_o (),
      .hit_or_o       (),
      .col_valid_o    (col_valid),
      .col_word_o     (col_word),
      .col_ready_i    (col_ready),
      .col_lost_o     (col_lost),
      .pixcfg_rsp_o   (),
      .seu_o          ()
  );

  // RUN SETTINGS
  int unsigned triggers_wanted = 20_000;
  int unsigned ready_percent = 100;
  int unsigned warmup = 600;
  pixel_field  field;
  edge_book    book;

  // TRIGGERS IN FLIGHT
  typedef struct {
    int          crossing;
    longint      issued;
    pixel_mask_t expected[int];  // region of the column
    int          last_row;
    int          last_region;
    int          records;
  } flight_t;

  bit          triggered                 [int];
  int unsigned free_tags                 [$];
  int unsigned order                     [$];  // tags in broadcast order
  flight_t     flights                   [int unsigned];

  // TALLIES
  longint      triggers = 0;
  longint      no_tag = 0;
  longint      no_tag_hits = 0;
  longint      hits = 0;
  longint      found = 0;
  longint      extra = 0;
  longint      records = 0;
  longint      lost_sum = 0;
  longint      checks = 0;
  longint      errors = 0;
  longint      empty_latency             [$];
  longint      latency                   [$];
  int          last_trigger_crossing = 0;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("FAIL %s", what);
    end
  endfunction

  function automatic int region_of(int row, int col);
    return (row / CORE_SIZE) * REGIONS_PER_CORE + 4 * ((row % CORE_SIZE) / 2) + col / 2;
  endfunction

  // CROSSING STEP
  function automatic void crossing_step(int n);
    pulse_t edges[$];
    int ends[$];
    field.step(n, edges, ends);
    foreach (ends[index]) discriminator[ends[index]/CORE_SIZE][ends[index]%CORE_SIZE] = 1'b0;
    foreach (edges[index]) begin
      int row = edges[index].pixel / CORE_SIZE;
      int col = edges[index].pixel % CORE_SIZE;
      discriminator[row][col] = 1'b1;
      book.add(n, region_of(row, col), 2 * (row % 2) + (col % 2), edges[index].length);
    end
    if (n >= int'(warmup) && triggers + triggered.num() < triggers_wanted && $urandom_range(
            TRIGGER_ODDS - 1
        ) == 0) begin
      triggered[n] = 1'b1;
      last_trigger_crossing = n;
    end
    book.forget_before(n - int'(TRIGGER_DELAY) - 4);
  endfunction

  // Expected pixels of crossing n, taken when its broadcast goes out, by
  // which time every association that concerns it has settled.
  function automatic void issue_trigger(int n, ref bcast_t drive);
    flight_t flight;
    int unsigned tag;
    int count = 0;
    if (book.crossings.exists(n)) begin
      foreach (book.crossings[n][region]) begin
        pixel_mask_t mask = book.expected(n, region);
        if (mask != 0) begin
          flight.expected[region] = mask;
          count += $countones(mask);
        end
      end
    end
    triggers++;
    hits += count;
    if (free_tags.size() == 0) begin
      no_tag++;
      no_tag_hits += count;
      return;
    end
    tag = free_tags.pop_front();
    flight.crossing = n;
    flight.issued = cycle;
    flight.last_row = -1;
    flight.last_region = -1;
    flight.records = 0;
    flights[tag] = flight;
    order.push_back(tag);
    drive.trig_valid = 1'b1;
    drive.trig_stamp = STAMP_W'(n);
    drive.trig_tag   = TAG_W'(tag);
  endfunction

  // STIMULUS
  always @(negedge clk) begin
    int n;
    int phase;
    bcast_t drive;
    n = int'(cycle / PHASES);
    phase = int'(cycle % PHASES);
    drive = bcast;
    drive.bx_strobe = 1'b0;
    drive.expire_valid = 1'b0;
    drive.trig_valid = 1'b0;
    if (rst_n) begin
      if (phase == 1) crossing_step(n);
      if (phase == 2 && triggered.exists(n - int'(TRIGGER_DELAY))) begin
        triggered.delete(n - int'(TRIGGER_DELAY));
        issue_trigger(n - int'(TRIGGER_DELAY), drive);
      end
      if (phase == 3) begin
        drive.expire_valid = 1'b1;
        drive.expire_stamp = STAMP_W'(n - int'(HOLD));
      end
      if (phase == PHASES - 2) begin
        drive.bx_strobe = 1'b1;
        drive.bx_stamp  = STAMP_W'(n);
      end
    end
    bcast <= drive;
    col_ready <= ($urandom_range(99) < ready_percent);
  end

  // COLUMN OUTPUT
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      lost_sum += col_lost;
      if (col_valid && col_ready) begin
        int unsigned tag;
        tag = col_word.tag;
        check(
            order.size() != 0 && order[0] == tag, $sformatf(
            "word with tag %0d, oldest tag in flight %0d", tag, (order.size() != 0) ? order[0] : -1
            ));
        if (order.size() != 0 && order[0] == tag) begin
          if (col_word.token) finish_tag(tag);
          else take_record(tag);
        end
      end
    end
  end

  function automatic void take_record(int unsigned tag);
    int row = col_word.core_row;
    int region = col_word.region;
    int key = row * REGIONS_PER_CORE + region;
    records++;
    flights[tag].records++;
    check(
        row > flights[tag].last_row || row == flights[tag].last_row &&
          region > flights[tag].last_region,
        $sformatf(
        "tag %0d record %0d/%0d after %0d/%0d",
        tag,
        row,
        region,
        flights[tag].last_row,
        flights[tag].last_region
        ));
    flights[tag].last_row = row;
    flights[tag].last_region = region;
    for (int pixel = 0; pixel < PIXELS_PER_REGION; pixel++) begin
      if (col_word.hit_map[pixel]) begin
        if (flights[tag].expected.exists(key) && flights[tag].expected[key][pixel]) begin
          found++;
          flights[tag].expected[key][pixel] = 1'b0;
        end else begin
          extra++;
        end
      end
    end
  endfunction

  function automatic void finish_tag(int unsigned tag);
    longint delay = cycle - flights[tag].issued;
    latency.push_back(delay);
    if (flights[tag].records == 0) empty_latency.push_back(delay);
    void'(order.pop_front());
    flights.delete(tag);
    free_tags.push_back(tag);
  endfunction

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > longint'(warmup + TRIGGER_DELAY + 200 + triggers_wanted * TRIGGER_ODDS * 2) * PHASES)
      $fatal(1, "watchdog expired");
  end

  initial begin
    real inefficiency;
    void'($value$plusargs("triggers=%d", triggers_wanted));
    void'($value$plusargs("ready_percent=%d", ready_percent));
    field = new(PIXEL_ROWS, CORE_SIZE, 1.0);
    book  = new();
    for (int unsigned tag = 0; tag < NUM_TAGS; tag++) free_tags.push_back(tag);
    bcast = '0;
    bcast.tot_limit = TOT_W'(TOT_LIMIT);
    bcast.tw_enable = 1'b1;
    bcast.tw_threshold = TOT_W'(TW_THRESHOLD);
    discriminator = '0;
    col_ready = 1'b1;
    // A falling edge applies the asynchronous reset before the first clock.
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (triggers == triggers_wanted && order.size() == 0);
    repeat (4 * PHASES) @(posedge clk);

    inefficiency = real'(hits - found + no_tag_hits) / real'(hits);
    $display("perf column rows %0d triggers %0d crossings %0d ready_percent %0d", CORE_ROWS,
             triggers, last_trigger_crossing - warmup + 1, ready_percent);
    $display("perf hits %0d found %0d missing %0d extra %0d no_tag %0d records %0d lost_sum %0d",
             hits, found, hits - found, extra, no_tag, records, lost_sum);
    $display("perf inefficiency %.6f", inefficiency);
    $display("perf token_latency empty_min %0d empty_mean %.1f all_p999 %.0f all_max %.0f",
             empty_latency.min() [0], real'(empty_latency.sum()) / empty_latency.size(),
             percentile(latency, 0.999), percentile(latency, 1.0));
    if (checks == 0 || hits == 0) $display("FAIL nothing checked");
    else if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
