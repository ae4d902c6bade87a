  // Latency writes under traffic, raised, lowered, clamped to the value held,
  // stepped by four and repeated with the value held. Random triggers name the
  // crossing in which they are drawn, so after each write the crossings
  // within the new latency are triggered as well.
  task automatic lf2_step(int value, int crossings);
    env.source.push_write(REG_LATENCY, value);
    env.source.push_read(REG_LATENCY);
    wait_commands();
    for (int n = env.crossing - env.model.latency_now() + 12; n < env.crossing; n += 6) void'(trigger_at(n));
    wait_crossings(crossings);
  endtask

  function automatic int lf2_count(lost_pred_e kind, int first, int last);
    int total = 0;
    foreach (env.lost_flag.judged[n]) if (n >= first && n <= last && env.lost_flag.judged[n] == kind) total++;
    return total;
  endfunction

  task automatic test_lf2();
    int raised;
    int repeated;
    bench_start();
    wait_lock();
    write_reg(REG_LATENCY, 16);
    env.trigger_rate = 1.0 / 4.0;
    env.sensor.density = 0.00094;
    env.sensor.random_on = 1;
    env.trigger_from = env.crossing;
    env.random_triggers = 1;
    wait_crossings(150);
    lf2_step(500, 600);
    raised = env.model.latency_hist[$].crossing;
    lf2_step(16, 150);
    lf2_step(5, 150);
    lf2_step(100, 200);
    lf2_step(104, 200);
    lf2_step(104, 200);
    repeated = env.model.latency_hist[$].crossing;
    env.random_triggers = 0;
    wait_crossings(120);
    env.sensor.random_on = 0;
    drain();
    omr_log::check(lf2_count(LOST_REQUIRED, raised - 490, raised - 10) > 20,
                   $sformatf("lf2: %0d events of crossings before the raise were required to carry the flag", lf2_count(LOST_REQUIRED, raised - 490, raised - 10)));
    omr_log::check(lf2_count(LOST_FORBIDDEN, repeated - 100, repeated + 100) > 10,
                   $sformatf("lf2: %0d events around the repeated write were forbidden the flag", lf2_count(LOST_FORBIDDEN, repeated - 100, repeated + 100)));
    omr_log::check(env.lost_flag.required > 0 && env.lost_flag.forbidden > 0,
                   $sformatf("lf2: %0d flags required and %0d forbidden", env.lost_flag.required, env.lost_flag.forbidden));
    read_counters();
    drain();
    finish_test(200);
  endtask
