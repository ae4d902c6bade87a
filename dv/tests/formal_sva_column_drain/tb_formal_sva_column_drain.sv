// Column drain proof harness under random stimulus, so its properties also run as SVA.
module tb_formal_sva_column_drain;

  localparam int unsigned CYCLES = 200_000;
  localparam int unsigned SETUPS = 6;
  localparam int unsigned STAGE_COUNT[SETUPS] = '{2, 3, 5, 2, 2, 4};
  localparam bit SETUP_FAIR[SETUPS] = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0};
  localparam bit SETUP_FLUSH[SETUPS] = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1};
  localparam int unsigned FLUSH_PER_MILLE = 4;
  localparam int unsigned MAX_STAGES = 5;

  logic        clk = 1'b0;
  int unsigned cycle;
  int unsigned offer_percent;
  int unsigned emit_percent;
  int unsigned finish_percent;
  int unsigned ready_percent;

  always #1 clk = ~clk;

  int unsigned tokens [SETUPS][MAX_STAGES];
  int unsigned records[SETUPS][MAX_STAGES];
  int unsigned watched[SETUPS][MAX_STAGES];
  int unsigned flushes[SETUPS][MAX_STAGES];

  // One harness per setup and watched core.
  for (genvar setup = 0; setup < SETUPS; setup++) begin : g_setup
    localparam int unsigned STAGES = STAGE_COUNT[setup];
    localparam int unsigned STAGE_W = $clog2(STAGES + 1);

    for (genvar watch = 0; watch < STAGES; watch++) begin : g_watch
      logic              flush;
      logic              head_offer;
      logic [STAGES-1:0] emit;
      logic [STAGES-1:0] finish;
      logic              down_ready;
      logic [       3:0] watch_index = 4'($urandom);

      omr_column_drain_harness #(
          .STAGES    (STAGES),
          .FAIR      (SETUP_FAIR[setup]),
          .BOUND     (9),
          .TAKE_BOUND(11),
          .FLUSH     (SETUP_FLUSH[setup])
      ) u_harness (
          .clk_i        (clk),
          .flush_i      (flush),
          .head_offer_i (head_offer),
          .emit_i       (emit),
          .finish_i     (finish),
          .down_ready_i (down_ready),
          .watch_stage_i(STAGE_W'(watch)),
          .watch_index_i(watch_index)
      );

      always @(posedge clk) begin
        flush      <= $urandom_range(999) < FLUSH_PER_MILLE;
        head_offer <= $urandom_range(99) < offer_percent;
        for (int stage = 0; stage < STAGES; stage++) begin
          emit[stage]   <= $urandom_range(99) < emit_percent;
          finish[stage] <= $urandom_range(99) < finish_percent;
        end
        down_ready <= $urandom_range(99) < ready_percent;
        if (u_harness.rst_n && u_harness.out_fire) begin
          if (u_harness.out_word.token) tokens[setup][watch]++;
          else records[setup][watch]++;
        end
        if (u_harness.rst_n && u_harness.watch_leave) watched[setup][watch]++;
        if (u_harness.rst_n && u_harness.flush) flushes[setup][watch]++;
      end
    end
  end

  initial begin
    bit quiet;
    quiet = 1'b0;
    offer_percent = 50;
    emit_percent = 50;
    finish_percent = 30;
    ready_percent = 50;
    while (cycle < CYCLES) begin
      @(posedge clk);
      cycle++;
      if (cycle % 3000 == 0) begin
        offer_percent  = $urandom_range(100, 10);
        emit_percent   = $urandom_range(100, 10);
        finish_percent = $urandom_range(60, 5);
        ready_percent  = $urandom_range(100, 10);
      end
    end
    for (int setup = 0; setup < SETUPS; setup++) begin
      for (int watch = 0; watch < STAGE_COUNT[setup]; watch++) begin
        $display(
            "%0d stages, %s, core %0d watched: %0d tokens, %0d records, %0d watched out, %0d flushes",
            STAGE_COUNT[setup], SETUP_FAIR[setup] ? "fair" : "free", watch, tokens[setup][watch],
            records[setup][watch], watched[setup][watch], flushes[setup][watch]);
        if (tokens[setup][watch] < 1000 || records[setup][watch] < 1000
            || watched[setup][watch] < 100 || (SETUP_FLUSH[setup] && flushes[setup][watch] < 100)) begin
          $display("FAIL %0d stages, core %0d: too little traffic", STAGE_COUNT[setup], watch);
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
