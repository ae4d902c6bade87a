  // Uses the upset sites of top_seu.svh.
  localparam int LOSS_WATCHDOG = 300;  // crossings

`ifdef OMR_TB_FLUSH_WINDOW
  // Drops the next root token with two upsets, then waits for the watchdog.
  // Without traffic, one event at a time is planted until a root token can be dropped.
  // Events from the oldest one still expected up to two crossings after the
  // timeout trailer form the flush window, and every later event is checked
  // in full. Returns the end of the window.
  task automatic loss_and_recovery(string label, int limit, bit quiet, output int window_end);
    int pending[$];
    int planted = -1000;
    int from;
    int start;
    omr_exp_event flagged = null;
    window_end = env.crossing;
    seu_site = SEU_LOSS_ROOT;
    seu_taken = 0;
    seu_armed = 1;
    start = clocks;
    while (seu_armed && clocks - start < limit) begin
      if (quiet && env.model.expected.size() == 0 && env.crossing > planted + env.model.latency_now() + 60) begin
        planted = env.crossing + 10;
        while (!trigger_at(planted)) planted++;
        for (int c = 0; c < CORE_COLS; c++) void'(hit_at(8 * c + int'(urand(8)), 8 * c + int'(urand(8)), planted, urand_between(2, 9)));
      end
      @(posedge clk);
    end
    if (seu_armed) begin
      seu_armed = 0;
      omr_log::error($sformatf("token loss, %s: no root token after a record in %0d clocks", label, limit));
      return;
    end
    omr_log::check(seu_taken, $sformatf("token loss, %s: the two flips did not take", label));
    omr_log::check(env.model.expected.size() > 0, $sformatf("token loss, %s: no event open at the flip", label));
    if (env.model.expected.size() == 0) return;
    foreach (env.model.expected[i]) pending.push_back(env.model.expected[i].l1id);
    from = env.model.expected[0].d;
    env.flush_from = from;
    env.flush_until = 1 << 30;
    omr_log::note($sformatf("token loss, %s: root token dropped in clock %0d, oldest open event L1ID %0d decided in %0d", label,
                            seu_clock, pending[0], from));

    // first timeout
    start = env.crossing;
    while (flagged == null && env.crossing < start + LOSS_WATCHDOG + 300) begin
      @(posedge clk);
      foreach (env.model.done[i]) if (flagged == null && env.model.done[i].timeout && env.model.done[i].d >= from) flagged = env.model.done[i];
    end
    if (flagged == null) begin
      omr_log::error($sformatf("token loss, %s: no event flagged timeout within %0d crossings of the loss", label, env.crossing - start));
      env.flush_until = env.crossing;
      window_end = env.crossing;
      return;
    end
    begin
      bit open = 0;
      foreach (pending[i]) if (pending[i] == flagged.l1id) open = 1;
      omr_log::check(open, $sformatf("token loss, %s: L1ID %0d timed out, it was not open at the loss", label, flagged.l1id));
    end
    omr_log::check(flagged.trailer_crossing - flagged.d >= LOSS_WATCHDOG,
                   $sformatf("token loss, %s: timeout %0d crossings after the decision, limit %0d", label, flagged.trailer_crossing - flagged.d, LOSS_WATCHDOG));
    // The pool is blocked for at most 17 clocks after R, so events decided
    // two crossings after the trailer are past the flush.
    env.flush_until = flagged.trailer_crossing + 3;
    window_end = env.flush_until;
    omr_log::note($sformatf("token loss, %s: L1ID %0d flagged timeout, trailer in crossing %0d, window %0d to %0d", label, flagged.l1id,
                            flagged.trailer_crossing, from, env.flush_until));
  endtask

  function automatic int loss_events_after(int crossing);
    int count = 0;
    foreach (env.model.done[i]) if (env.model.done[i].d > crossing) count++;
    return count;
  endfunction

  task automatic test_token_loss();
    real density;
    int quiet_end;
    int busy_end;
    if (!$value$plusargs("density=%f", density)) density = 0.00094;
    if (CORE_ROWS != 8 || CORE_COLS != 8) $fatal(1, "token loss: the upset sites are mapped for 8 x 8 cores only");
    bench_start();
    wait_lock();
    write_reg(REG_LATENCY, 100);
    write_reg(REG_WATCHDOG, LOSS_WATCHDOG);
    write_reg(REG_STATUS_PERIOD, 700);
    random_traffic(30, density);
    drain();

    // LOSS WITH NO TRIGGER UNTIL THE TIMEOUT
    env.sensor.density = density;
    env.sensor.random_on = 1;
    // The empty beat left by the loss trips the tree's shape assertion, so the
    // tree's assertions are off from the loss to the end of the flush.
    seu_loss_alone = 1;
    $assertoff(0, u_dut.u_periphery.u_merge_tree);
    loss_and_recovery("no traffic", 8 * 12 * (env.model.latency_now() + 80), 1, quiet_end);
    wait_crossings(4);
    $asserton(0, u_dut.u_periphery.u_merge_tree);
    seu_loss_alone = 0;
    env.flush_from = 1 << 30;
    env.flush_until = -1;
    random_traffic(60, density);
    omr_log::check(loss_events_after(quiet_end) >= 40, $sformatf("token loss: only %0d events after the first recovery", loss_events_after(quiet_end)));

    // LOSS UNDER TRAFFIC
    env.sensor.random_on = 1;
    env.trigger_from = env.crossing + 2;
    env.trigger_limit = 1 << 30;
    env.random_triggers = 1;
    wait_crossings(100);
    loss_and_recovery("under traffic", 40000, 0, busy_end);
    env.trigger_limit = env.source.triggers_scheduled + 80;
    while (env.source.triggers_scheduled < env.trigger_limit) @(posedge bx_clk);
    env.random_triggers = 0;
    wait_crossings(4);
    env.sensor.random_on = 0;
    drain();
    omr_log::check(loss_events_after(busy_end) >= 40, $sformatf("token loss: only %0d events after the second recovery", loss_events_after(busy_end)));

    // counters and no reset
    seu_read_others();
    drain();
    omr_log::check(env.resets == 1, $sformatf("token loss: %0d resets", env.resets));
    finish_test(100);
  endtask
`else
  task automatic test_token_loss();
    omr_log::error("token loss: the environment has no flush window, so the timeout events of a recovery cannot be expected");
    finish_test(1);
  endtask
`endif
