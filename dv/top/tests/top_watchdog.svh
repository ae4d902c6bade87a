  // Uses the flush monitor and helpers of the token loss test and the upset sites of the upset test.
  localparam int WATCHDOG_LATENCY = 40;
  localparam int WATCHDOG_HEALTHY = 4000;  // the reset value

  // Every crossing from `first` on is triggered, so each issue slot is used
  // and some fall inside a flush window.
  function automatic int watchdog_train(int first, int count);
    int placed = 0;
    for (int n = first; n < first + count; n++) if (trigger_at(n)) placed++;
    return placed;
  endfunction

  // Dense random traffic with trains of consecutive triggers.
  task automatic watchdog_traffic(int triggers, real density, int trains);
    env.sensor.density = density;
    env.sensor.random_on = 1;
    env.trigger_rate = 1.0 / 6.0;
    env.trigger_from = env.crossing + 2;
    env.trigger_limit = env.source.triggers_scheduled + triggers;
    env.random_triggers = 1;
    for (int i = 0; i < trains; i++) begin
      wait_crossings(60);
      env.random_triggers = 0;
      wait_crossings(WATCHDOG_LATENCY / 4 + 4);
      void'(watchdog_train(env.crossing + 8, 24));
      wait_crossings(40);
      env.random_triggers = 1;
    end
    while (env.source.triggers_scheduled < env.trigger_limit) @(posedge bx_clk);
    env.random_triggers = 0;
    wait_crossings(4);
    env.sensor.random_on = 0;
    drain();
  endtask

  // Crossing n gets a hit in every pixel, so its event overfills the block
  // FIFO when one lane is active.
  function automatic void watchdog_fill(int n);
    for (int row = 0; row < PIXEL_ROWS; row++)
      for (int col = 0; col < PIXEL_COLS; col++) void'(hit_at(row, col, n, urand_between(3, 14)));
  endfunction

  function automatic bit watchdog_stalled();
    return env.stall_run >= PHASES && env.stall_clock >= PHASES * env.crossing - 2 * PHASES;
  endfunction

  task automatic watchdog_lanes(int mode);
    int start = env.crossing;
    write_reg(REG_LINK, mode);
    while (env.link.lane_mode != mode && env.crossing < start + 300) @(posedge bx_clk);
    omr_log::check(env.link.lane_mode == mode, $sformatf("watchdog: lane mode %0d not announced within 300 crossings", mode));
  endtask

  // SEU_LOGIC is left out, because the two flips of a dropped token may count.
  task automatic watchdog_read_counters();
    int addresses[$] = '{REG_STATUS, REG_LOSS_LO, REG_LOSS_HI, REG_SEU_REGS, REG_CMD_INVALID, REG_CMD_PROTOCOL, REG_TRIG_LOST, REG_EMPTY_EVENTS,
                         REG_TRUNCATED, REG_DUPLICATES, REG_WATCHDOG_EVENTS, REG_UNDEFINED, REG_L1ID};
    foreach (addresses[i]) env.source.push_read(addresses[i]);
    wait_commands();
  endtask

  // Drain times from issue to trailer of the events decided after a crossing.
  function automatic void watchdog_drain_times(int crossing, output int shortest, output int longest);
    shortest = 1 << 30;
    longest = 0;
    foreach (env.model.done[i]) begin
      omr_exp_event item = env.model.done[i];
      if (item.d <= crossing || item.empty) continue;
      shortest = min_int(shortest, item.trailer_crossing - item.issue_lb / PHASES);
      longest = max_int(longest, item.trailer_crossing - item.issue_lb / PHASES);
    end
  endfunction

  task automatic test_watchdog();
    real density;
    int limits[2] = '{2, 6};
    int shortest;
    int longest;
    int mark;
    int first_flush;
    int window_events = 0;
    int partial = 0;
    int raised;
    int settled;
    int printed;
    omr_flush flush;
    if (!$value$plusargs("density=%f", density)) density = 0.003;
    if ($value$plusargs("errors_printed=%d", printed)) omr_log::max_printed = printed;
    if (CORE_ROWS != 8 || CORE_COLS != 8) $fatal(1, "watchdog: the upset sites are mapped for 8 x 8 cores only");
    bench_start();
    wait_lock();
    env.recovery_checks = 1;
    write_reg(REG_LATENCY, WATCHDOG_LATENCY);
    write_reg(REG_MARKER_PERIOD, 40);

    // HEALTHY EVENTS
    mark = env.crossing;
    watchdog_traffic(40, density, 0);
    watchdog_drain_times(mark, shortest, longest);
    omr_log::note($sformatf("watchdog: healthy events take %0d to %0d crossings from issue to trailer", shortest, longest));
    omr_log::check(env.flushes.size() == 0, $sformatf("watchdog: %0d flushes at the reset limit", env.flushes.size()));
    recovery_read_count("watchdog, healthy");

    // LIMIT BELOW THE DRAIN TIME
    foreach (limits[i]) begin
      first_flush = env.flushes.size();
      mark = env.crossing;
      write_reg(REG_WATCHDOG, limits[i]);
      watchdog_traffic(60, density, 2);
      recovery_report(first_flush);
      omr_log::check(env.flushes.size() - first_flush >= 5,
                     $sformatf("watchdog: only %0d flushes with a limit of %0d crossings", env.flushes.size() - first_flush, limits[i]));
      for (int f = first_flush; f < env.flushes.size(); f++) begin
        window_events += env.flushes[f].window_events;
        if (env.flushes[f].first != null && env.flushes[f].first.records > 0) partial++;
      end
      recovery_read_count($sformatf("watchdog, limit %0d", limits[i]));
    end
    omr_log::note($sformatf("watchdog: %0d empty events in flush windows, %0d timed-out events kept records", window_events, partial));
    omr_log::check(window_events > 0, "watchdog: no trigger was issued while a flush blocked the pool");
    // A flush writes all three copies alike, so it counts no correction.
    read_reg(REG_SEU_LOGIC);
    drain();

    // FLUSH UNDER BACK-PRESSURE
    // One lane cannot carry the full event, so the builder output stalls. The
    // token of the full event is then dropped, and the next event's records
    // end it with a tag error while the output is still stalled.
    write_reg(REG_WATCHDOG, LOSS_WATCHDOG);
    env.tag_pressure = 1;
    watchdog_lanes(0);
    first_flush = env.flushes.size();
    env.sensor.density = density / 4;
    env.sensor.random_on = 1;
    mark = env.crossing + 20;
    while (!trigger_at(mark)) mark++;
    watchdog_fill(mark);
    env.trigger_rate = 1.0 / 10.0;
    env.trigger_from = mark + 4;
    env.trigger_limit = 1 << 30;
    env.random_triggers = 1;
    wait_until_crossing(mark + WATCHDOG_LATENCY);
    while (!watchdog_stalled() && env.crossing < mark + WATCHDOG_LATENCY + 400) @(posedge bx_clk);
    omr_log::check(watchdog_stalled(), "watchdog: the full event never held back the builder output for a crossing");
    seu_loss_alone = 1;
    env.keep_records = 1;
    // a token dropped alone in slot 0 breaks the shape checks of the token loss test
    loss_mask_on();
    seu_site = SEU_LOSS_ROOT;
    seu_taken = 0;
    seu_armed = 1;
    while (seu_armed && env.crossing < mark + WATCHDOG_LATENCY + 2000) @(posedge bx_clk);
    if (seu_armed) begin
      seu_armed = 0;
      omr_log::error("watchdog: no root token passed under back-pressure");
    end else omr_log::note($sformatf("watchdog: root token dropped in clock %0d under back-pressure", seu_clock));
    omr_log::check(seu_taken, "watchdog: the two flips did not take");
    if (seu_taken) env.upset_losses++;
    recovery_wait(first_flush, 2000, "watchdog, back-pressure", flush);
    wait_crossings(4);
    loss_mask_off("watchdog, back-pressure");
    seu_loss_alone = 0;
    env.keep_records = 0;
    if (flush != null) omr_log::check(flush.stalled, $sformatf("watchdog: the flush launched in clock %0d found the builder output ready", flush.launch));
    wait_crossings(100);
    env.random_triggers = 0;
    wait_crossings(4);
    env.sensor.random_on = 0;
    watchdog_lanes(2);
    drain(30000);
    recovery_report(first_flush);
    recovery_read_count("watchdog, back-pressure");

    // LIMIT RAISED
    // Events in flight at the write may still time out on the old limit.
    write_reg(REG_WATCHDOG, WATCHDOG_HEALTHY);
    raised = env.crossing;
    wait_crossings(8);
    settled = env.flushes.size();
    watchdog_traffic(80, density, 2);
    omr_log::check(env.flushes.size() == settled, $sformatf("watchdog: %0d flushes after the limit was raised", env.flushes.size() - settled));
    omr_log::check(exact_events_after(raised + 8) >= 60,
                   $sformatf("watchdog: only %0d events judged in full after the limit was raised", exact_events_after(raised + 8)));
    recovery_read_count("watchdog, raised");

    omr_log::note($sformatf("watchdog: %0d flushes, %0d events timed out", env.flushes.size(), env.timed_out_events()));
    omr_log::check(env.resets == 1, $sformatf("watchdog: %0d resets", env.resets));
    watchdog_read_counters();
    drain();
    finish_test(200);
  endtask
