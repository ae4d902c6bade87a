// Tag pool proof harness under random stimulus, so its properties also run as SVA.
module tb_formal_sva_tag_pool;
  import omr_pkg::*;

  localparam int unsigned CYCLES = 200_000;
  localparam int unsigned SIZES = 3;
  localparam int unsigned TAG_COUNT[SIZES] = '{8, 12, 64};

  logic        clk = 1'b0;
  int unsigned cycle;
  int unsigned take_percent;
  int unsigned release_percent;
  int unsigned hold_percent;  // chance per clock that a hold window starts

  always #1 clk = ~clk;

  int unsigned takes   [SIZES];
  int unsigned releases[SIZES];
  int unsigned offers  [SIZES];
  int unsigned empty   [SIZES];  // clocks with every tag allocated
  int unsigned held    [SIZES];  // clocks with a tag free and the offer held

  for (genvar size = 0; size < SIZES; size++) begin : g_size
    localparam int unsigned NUM_TAGS = TAG_COUNT[size];

    logic                    take_request;
    logic                    release_request;
    logic        [TAG_W-1:0] release_pick;
    logic                    hold = 1'b0;
    int unsigned             hold_left = 0;

    omr_tag_pool_harness #(
        .NUM_TAGS(NUM_TAGS)
    ) u_harness (
        .clk_i            (clk),
        .take_request_i   (take_request),
        .hold_i           (hold),
        .release_request_i(release_request),
        .release_pick_i   (release_pick)
    );

    // Releases pick a random allocated tag most of the time, so the pool
    // drains as well as fills.
    always @(posedge clk) begin
      int unsigned pick;
      take_request    <= $urandom_range(99) < take_percent;
      release_request <= $urandom_range(99) < release_percent;
      pick = $urandom_range(NUM_TAGS - 1);
      for (int step = 0; step < NUM_TAGS; step++) begin
        if (u_harness.allocated_q[(pick+step)%NUM_TAGS] || $urandom_range(9) == 0) begin
          pick = (pick + step) % NUM_TAGS;
          break;
        end
      end
      release_pick <= ($urandom_range(19) == 0) ? TAG_W'($urandom) : TAG_W'(pick);

      // hold windows as long as a recovery blocks the pool, 9 to 17 clocks
      if (hold_left > 0) begin
        hold_left--;
      end else if ($urandom_range(999) < hold_percent) begin
        hold_left = $urandom_range(17, 9);
      end
      hold <= (hold_left > 0);
      if (u_harness.rst_n) begin
        if (u_harness.take) takes[size]++;
        if (u_harness.release_valid) releases[size]++;
        if (u_harness.settled_q && u_harness.free_valid) offers[size]++;
        if (u_harness.settled_q && u_harness.allocated_q == '1) empty[size]++;
        if (u_harness.settled_q && hold && u_harness.free_last_q != '0) held[size]++;
      end
    end
  end

  initial begin
    bit quiet;
    quiet = 1'b0;
    take_percent = 50;
    release_percent = 50;
    hold_percent = 20;
    while (cycle < CYCLES) begin
      @(posedge clk);
      cycle++;
      if (cycle % 2000 == 0) begin
        take_percent = $urandom_range(100, 5);
        release_percent = $urandom_range(100, 5);
        hold_percent = $urandom_range(60, 0);
      end
    end
    for (int size = 0; size < SIZES; size++) begin
      $display("%0d tags: %0d takes, %0d releases, %0d offers, %0d clocks exhausted, %0d held",
               TAG_COUNT[size], takes[size], releases[size], offers[size], empty[size], held[size]);
      if (takes[size] < 1000 || releases[size] < 1000 || offers[size] < 1000 || empty[size] < 100
          || held[size] < 1000) begin
        $display("FAIL %0d tags: too little traffic", TAG_COUNT[size]);
        quiet = 1'b1;
      end
    end
    if (!quiet) $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(4 * CYCLES + 1000);
    $fatal(1, "watchdog: simulation did not finish");
  end

endmodule
