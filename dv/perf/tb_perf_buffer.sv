// Inefficiency at the design point from a statistical model of every region buffer of the matrix.
`timescale 1ns / 1ps

module tb_perf_buffer;
  import omr_pkg::*;
  import omr_perf_pkg::*;

  parameter int unsigned CORE_ROWS = 48;
  parameter int unsigned CORE_COLS = 56;
  parameter int unsigned BUFFER_DEPTH = 8;

  localparam int unsigned PIXEL_ROWS = CORE_ROWS * CORE_SIZE;
  localparam int unsigned PIXEL_COLS = CORE_COLS * CORE_SIZE;
  localparam int unsigned REGIONS = PIXEL_ROWS * PIXEL_COLS / PIXELS_PER_REGION;
  localparam int unsigned WARMUP = 1500;

  // RUN SETTINGS
  int unsigned triggers_wanted = 20_000;
  int unsigned drain = 160;  // crossings from trigger arrival to the read of its entries
  int unsigned rate_milli = 1000;

  pixel_field field;
  edge_book book;
  int releases[REGIONS][$];  // crossing each held entry leaves
  bit allocated[int][int];  // crossing, region
  bit triggered[int];

  // TALLIES
  longint triggers = 0;
  longint hits = 0;
  longint lost = 0;
  longint attempts = 0;
  longint refused = 0;

  function automatic int region_of(int pixel);
    int row = pixel / PIXEL_COLS;
    int col = pixel % PIXEL_COLS;
    return (row / 2) * (PIXEL_COLS / 2) + col / 2;
  endfunction

  function automatic int pixel_of(int pixel);
    int row = pixel / PIXEL_COLS;
    int col = pixel % PIXEL_COLS;
    return 2 * (row % 2) + (col % 2);
  endfunction

  // Entries of a triggered crossing stay until they are read. An emptied
  // follower leaves once its own pulses and the large hit before it are
  // known, as in the region bench, whose rule matches the RTL loss for loss.
  function automatic void allocate(int n, int region);
    int held = 0;
    int release_at;
    int longest = 1;
    byte kind = book.member(n, region);
    region_edges_t current = book.get(n, region);
    foreach (releases[region][index]) begin
      if (releases[region][index] > n) begin
        releases[region][held] = releases[region][index];
        held++;
      end
    end
    while (releases[region].size() > held) void'(releases[region].pop_back());
    attempts++;
    if (held >= int'(BUFFER_DEPTH)) begin
      refused++;
      return;
    end
    for (int pixel = 0; pixel < PIXELS_PER_REGION; pixel++) begin
      if (current.edges[pixel] && int'(current.tot[pixel]) > longest) longest = current.tot[pixel];
    end
    if (kind == "S" && has_entry(n - 1, region)) release_at = n + 1 + longest;
    else if (triggered.exists(n)) release_at = n + int'(LATENCY + drain);
    else release_at = n + int'(HOLD);
    releases[region].push_back(release_at);
    allocated[n][region] = 1'b1;
  endfunction

  function automatic bit has_entry(int n, int region);
    return allocated.exists(n) && allocated[n].exists(region);
  endfunction

  // Hits of triggered crossing n, judged once crossing n + 1 is known.
  function automatic void account(int n);
    if (!book.crossings.exists(n)) return;
    foreach (book.crossings[n][region]) begin
      region_edges_t earlier = book.get(n - 1, region);
      region_edges_t current = book.get(n, region);
      region_edges_t later = book.get(n + 1, region);
      pixel_mask_t   own = current.edges & ((earlier.over != 0) ? ~current.under : '1);
      pixel_mask_t   moved_in = (current.over != 0) ? later.under : '0;
      hits += $countones(own) + $countones(moved_in);
      if (!has_entry(n, region)) lost += $countones(own) + $countones(moved_in);
      else if (!has_entry(n + 1, region)) lost += $countones(moved_in);
    end
  endfunction

  initial begin
    pulse_t edges[$];
    int ends[$];
    int n = 0;
    int oldest;
    real inefficiency;
    void'($value$plusargs("triggers=%d", triggers_wanted));
    void'($value$plusargs("drain=%d", drain));
    void'($value$plusargs("rate_milli=%d", rate_milli));
    field = new(PIXEL_ROWS, PIXEL_COLS, real'(rate_milli) / 1000.0);
    book  = new();
    while (triggers < triggers_wanted || triggered.num() != 0) begin
      int touched[$];
      touched.delete();
      if (n >= int'(WARMUP) && triggers < triggers_wanted && $urandom_range(
              TRIGGER_ODDS - 1
          ) == 0) begin
        triggered[n] = 1'b1;
        triggers++;
      end
      field.step(n, edges, ends);
      foreach (edges[index]) begin
        int region;
        region = region_of(edges[index].pixel);
        if (book.get(n, region).edges == 0) touched.push_back(region);
        book.add(n, region, pixel_of(edges[index].pixel), edges[index].length);
      end
      foreach (touched[index]) allocate(n, touched[index]);
      if (triggered.exists(n - 1)) begin
        account(n - 1);
        triggered.delete(n - 1);
      end
      book.forget_before(n - 2);
      while (allocated.first(oldest) && oldest < n - 2) allocated.delete(oldest);
      n++;
      if (n > int'(WARMUP + triggers_wanted * TRIGGER_ODDS * 2)) $fatal(1, "watchdog expired");
    end

    inefficiency = (hits == 0) ? 1.0 : real'(lost) / real'(hits);
    $display(
        "perf buffer regions %0d depth %0d triggers %0d crossings %0d drain %0d rate_milli %0d",
        REGIONS, BUFFER_DEPTH, triggers, n - WARMUP, drain, rate_milli);
    $display("perf hits %0d lost %0d entries %0d refused %0d", hits, lost, attempts, refused);
    $display("perf inefficiency %.7f", inefficiency);
    if (hits == 0) $display("FAIL nothing measured");
    else $display("TEST PASSED");
    $finish;
  end

endmodule
