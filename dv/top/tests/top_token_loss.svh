  // Uses the upset sites of top_seu.svh.
  localparam int LOSS_WATCHDOG = 300;  // crossings
  // The wait for a root beat holding a record and the root token is long,
  // because under this traffic such a beat comes about once in 18,000 clocks
  // and the first can take over 49,000.
  localparam int LOSS_PAIR_WAIT = 160000;  // clocks

  // FLUSH MONITOR
  // The broadcast entering the periphery's output register gives the launch
  // clock of every flush and tagged trigger. The bench reads it before the
  // clock edge, so the clock is the one that the edge ends, and the strobe
  // must fall in phase 7.
  always @(posedge clk) begin
    if (env != null && env.recovery_checks && rst_n && !awaiting_crossing) begin
      if (u_dut.u_periphery.bcast.bx_strobe) omr_log::check(phase == 7, $sformatf("flush monitor: strobe seen in phase %0d", phase));
      if (u_dut.u_periphery.bcast.flush) env.flush_launched(PHASES * env.crossing + phase);
      if (u_dut.u_periphery.bcast.trig_valid) env.trigger_launched(PHASES * env.crossing + phase);
      if (u_dut.u_periphery.u_event_builder.evt_valid_o && !u_dut.u_periphery.u_event_builder.evt_ready_i)
        env.output_stalled(PHASES * env.crossing + phase);
    end
  end

  // Waits for the timed-out event of flush `index`, then for the end of its window.
  task automatic recovery_wait(int index, int limit, string label, output omr_flush flush);
    int start = env.crossing;
    flush = null;
    while (env.flush_open < index && env.crossing < start + limit) @(posedge bx_clk);
    if (env.flush_open < index) begin
      omr_log::error($sformatf("%s: no event timed out within %0d crossings, %0d flushes launched", label, limit, env.flushes.size() - index));
      return;
    end
    flush = env.flushes[index];
    wait_until_crossing(flush.crossing + 3);
  endtask

  // The counter is compared with the timeout flags received, so it is read
  // with no event in flight.
  task automatic recovery_read_count(string label);
    int pushed = env.crossing;
    int waited = 0;
    bit found = 0;
    omr_log::check(env.model.expected.size() == 0, $sformatf("%s: %0d events in flight at the WATCHDOG_EVENTS read", label, env.model.expected.size()));
    env.source.push_read(REG_WATCHDOG_EVENTS);
    while (!found && waited < 400) begin
      @(posedge bx_clk);
      waited++;
      foreach (env.model.reads[i])
        if (!found && env.model.reads[i].addr == REG_WATCHDOG_EVENTS && env.model.reads[i].d > pushed) begin
          env.model.reads[i].kind = 0;
          env.model.reads[i].value = min_int(env.timed_out_events(), 65535);
          found = 1;
          omr_log::note($sformatf("%s: WATCHDOG_EVENTS read decided in crossing %0d, expected %0d", label, env.model.reads[i].d,
                                  env.model.reads[i].value));
        end
    end
    omr_log::check(found, $sformatf("%s: WATCHDOG_EVENTS read never decided", label));
    drain();
  endtask

  function automatic void recovery_report(int first);
    for (int i = first; i < env.flushes.size(); i++) begin
      string cause = "limit";
      string output_state = "free";
      if (env.flushes[i].tag_error) cause = "tag error";
      if (env.flushes[i].stalled) output_state = "held back";
      omr_log::note($sformatf("flush %0d: launched in clock %0d, L1ID %0d timed out on its %s, %0d closed, %0d empty in the window, output %s", i,
                              env.flushes[i].launch, env.flushes[i].opener, cause, env.flushes[i].closed, env.flushes[i].window_events, output_state));
    end
  endfunction

  // Tagged events decided after a crossing, which were judged in full.
  function automatic int exact_events_after(int crossing);
    int count = 0;
    foreach (env.model.done[i]) if (env.model.done[i].d > crossing && env.model.done[i].recovery == 0 && !env.model.done[i].empty) count++;
    return count;
  endfunction

  // LOSS MASK
  // A root token dropped alone in slot 0 leaves a beat with no valid word,
  // which these shape checks must reject. They are masked from the loss to the
  // end of its flush, and every other check stays on.
  function automatic void loss_mask_entries(output string names[3], output string scopes[3]);
    // the root node sends the empty beat out
    names[0]  = "a_out_shape";
    scopes[0] = "*.u_periphery.u_merge_tree.g_level[2].g_link[0].g_node.u_node";
    // the tree passes it on as its root beat
    names[1]  = "a_root_shape";
    scopes[1] = "*.u_periphery.u_merge_tree";
    // the event builder takes it as its root input
    names[2]  = "a_root_shape";
    scopes[2] = "*.u_periphery.u_event_builder";
  endfunction

  function automatic void loss_mask_on();
    string names[3];
    string scopes[3];
    loss_mask_entries(names, scopes);
    foreach (names[i]) omr_assert_pkg::mask(names[i], scopes[i]);
  endfunction

  // Each entry must have masked exactly one instance.
  task automatic loss_mask_off(string label);
    string names[3];
    string scopes[3];
    loss_mask_entries(names, scopes);
    omr_log::check(omr_assert_pkg::masked_now == 3, $sformatf("%s: %0d checks masked, expected 3", label, omr_assert_pkg::masked_now));
    foreach (names[i]) omr_assert_pkg::unmask(names[i], scopes[i]);
    @(posedge clk);
    omr_log::check(omr_assert_pkg::masked_now == 0, $sformatf("%s: %0d checks still masked", label, omr_assert_pkg::masked_now));
  endtask

  // Drops the next root token with two upsets and waits for the recovery.
  // Without traffic, one event at a time is planted until a root token can be dropped.
  task automatic loss_and_recovery(string label, int limit, bit quiet, output int window_end);
    int pending[$];
    int planted = -1000;
    int start;
    int index = env.flushes.size();
    bit open = 0;
    omr_flush flush;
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
    if (seu_taken) env.upset_losses++;
    omr_log::check(env.model.expected.size() > 0, $sformatf("token loss, %s: no event open at the flip", label));
    if (env.model.expected.size() == 0) return;
    foreach (env.model.expected[i]) pending.push_back(env.model.expected[i].l1id);
    omr_log::note($sformatf("token loss, %s: root token dropped in clock %0d, oldest open event L1ID %0d", label, seu_clock, pending[0]));

    recovery_wait(index, LOSS_WATCHDOG + 300, $sformatf("token loss, %s", label), flush);
    window_end = env.crossing;
    if (flush == null) return;
    foreach (pending[i]) if (pending[i] == flush.opener) open = 1;
    omr_log::check(open, $sformatf("token loss, %s: L1ID %0d timed out, it was not open at the loss", label, flush.opener));

    // Alone in the chip, the event is taken at once and times out on the limit.
    if (quiet) begin
      omr_log::check(!flush.tag_error, $sformatf("token loss, %s: L1ID %0d flagged tag error with no other event in flight", label, flush.opener));
      omr_log::check(flush.launch <= flush.first.issue_ub + PHASES * (LOSS_WATCHDOG + 3),
                     $sformatf("token loss, %s: flush launched %0d clocks after the issue, limit %0d crossings", label,
                               flush.launch - flush.first.issue_ub, LOSS_WATCHDOG));
    end
  endtask

  task automatic test_token_loss();
    real density;
    int quiet_end;
    int busy_end;
    int printed;
    if (!$value$plusargs("density=%f", density)) density = 0.00094;
    if ($value$plusargs("errors_printed=%d", printed)) omr_log::max_printed = printed;
    if (CORE_ROWS != 8 || CORE_COLS != 8) $fatal(1, "token loss: the upset sites are mapped for 8 x 8 cores only");
    bench_start();
    wait_lock();
    env.recovery_checks = 1;
    // every record of the event reached the root ahead of its token
    env.keep_records = 1;
    write_reg(REG_LATENCY, 100);
    write_reg(REG_WATCHDOG, LOSS_WATCHDOG);
    write_reg(REG_STATUS_PERIOD, 700);
    random_traffic(30, density);
    drain();
    recovery_read_count("token loss, before");

    // LOSS WITH NO TRIGGER UNTIL THE TIMEOUT
    env.sensor.density = density;
    env.sensor.random_on = 1;
    seu_loss_alone = 1;
    loss_mask_on();
    loss_and_recovery("no traffic", 8 * 12 * (env.model.latency_now() + 80), 1, quiet_end);
    wait_crossings(4);
    loss_mask_off("token loss, no traffic");
    seu_loss_alone = 0;
    random_traffic(60, density);
    drain();
    recovery_read_count("token loss, no traffic");
    omr_log::check(exact_events_after(quiet_end) >= 40, $sformatf("token loss: only %0d events judged in full after the first recovery",
                                                                  exact_events_after(quiet_end)));

    // LOSS UNDER TRAFFIC
    env.sensor.random_on = 1;
    env.trigger_from = env.crossing + 2;
    env.trigger_limit = 1 << 30;
    env.random_triggers = 1;
    wait_crossings(100);
    loss_and_recovery("under traffic", LOSS_PAIR_WAIT, 0, busy_end);
    env.trigger_limit = env.source.triggers_scheduled + 80;
    while (env.source.triggers_scheduled < env.trigger_limit) @(posedge bx_clk);
    env.random_triggers = 0;
    wait_crossings(4);
    env.sensor.random_on = 0;
    drain();
    recovery_read_count("token loss, under traffic");
    omr_log::check(exact_events_after(busy_end) >= 40, $sformatf("token loss: only %0d events judged in full after the second recovery",
                                                                 exact_events_after(busy_end)));

    // one flush per loss, no reset
    recovery_report(0);
    omr_log::check(env.flushes.size() == 2, $sformatf("token loss: %0d flushes for two lost tokens", env.flushes.size()));
    seu_read_others();
    drain();
    omr_log::check(env.resets == 1, $sformatf("token loss: %0d resets", env.resets));
    finish_test(100);
  endtask
