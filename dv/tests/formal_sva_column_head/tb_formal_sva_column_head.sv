// Column head proof harness under random stimulus, so its properties also run as SVA.
module tb_formal_sva_column_head;
  import omr_pkg::*;

  localparam int unsigned CYCLES = 200_000;
  localparam int unsigned SIZES = 4;
  localparam int unsigned TAG_COUNT[SIZES] = '{3, 4, 8, 32};
  localparam int unsigned WATCHES = 4;  // harnesses per size, each watching its own number
  localparam int unsigned FLUSH_PER_MILLE = 3;  // in the harnesses of odd number

  logic        clk = 1'b0;
  int unsigned cycle;
  int unsigned trigger_percent;
  int unsigned ready_percent;

  always #1 clk = ~clk;

  // The harness reset starts low, so the reset stage inside the head only
  // clears on the first clock edge. Assertions stay off until it has.
  initial begin
    $assertoff;
    repeat (3) @(posedge clk);
    $asserton;
  end

  int unsigned tokens [SIZES][WATCHES];
  int unsigned watched[SIZES][WATCHES];
  int unsigned due    [SIZES][WATCHES];  // clocks a watched token was owed and offered
  int unsigned flushes[SIZES][WATCHES];

  for (genvar size = 0; size < SIZES; size++) begin : g_size
    for (genvar watch = 0; watch < WATCHES; watch++) begin : g_watch
      logic             flush_request;
      logic             trig_request;
      logic [TAG_W-1:0] trig_tag;
      logic             token_ready;
      logic [      5:0] watch_index = 6'($urandom);

      omr_column_head_harness #(
          .NUM_TAGS(TAG_COUNT[size]),
          .INDEX_W (6),
          .FLUSH   (watch % 2 == 1)
      ) u_harness (
          .clk_i          (clk),
          .flush_request_i(flush_request),
          .trig_request_i (trig_request),
          .trig_tag_i     (trig_tag),
          .token_ready_i  (token_ready),
          .watch_index_i  (watch_index)
      );

      always @(posedge clk) begin
        flush_request <= $urandom_range(999) < FLUSH_PER_MILLE;
        trig_request  <= $urandom_range(99) < trigger_percent;
        trig_tag      <= TAG_W'($urandom);
        token_ready   <= $urandom_range(99) < ready_percent;
        if (u_harness.rst_n) begin
          if (u_harness.pop) tokens[size][watch]++;
          if (u_harness.watch_pop) watched[size][watch]++;
          if (u_harness.flush_q) flushes[size][watch]++;
          if (u_harness.watch_front && 32'(u_harness.age_q) > TOKEN_DELAY) due[size][watch]++;
        end
      end
    end
  end

  initial begin
    bit quiet;
    quiet = 1'b0;
    trigger_percent = 20;
    ready_percent = 50;
    while (cycle < CYCLES) begin
      @(posedge clk);
      cycle++;
      if (cycle % 3000 == 0) begin
        trigger_percent = $urandom_range(100, 2);
        ready_percent   = $urandom_range(100, 5);
      end
    end
    for (int size = 0; size < SIZES; size++) begin
      for (int watch = 0; watch < WATCHES; watch++) begin
        $display("%0d tags, harness %0d: %0d tokens, %0d watched, %0d clocks owed, %0d flushes",
                 TAG_COUNT[size], watch, tokens[size][watch], watched[size][watch],
                 due[size][watch], flushes[size][watch]);
        if (tokens[size][watch] < 1000 || watched[size][watch] < 20 || due[size][watch] < 20 ||
            (watch % 2 == 1 && flushes[size][watch] < 100)) begin
          $display("FAIL %0d tags: too little traffic", TAG_COUNT[size]);
          quiet = 1'b1;
        end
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
