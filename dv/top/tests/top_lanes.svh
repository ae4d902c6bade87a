  // Lane modes change at markers while triggers keep the link busy.
  task automatic test_lanes();
    int modes[$] = '{0, 1, 2, 1, 0, 2};
    bench_start();
    wait_lock();
    write_reg(REG_MARKER_PERIOD, 40);
    write_reg(REG_LATENCY, 40);
    env.sensor.density = 0.003;
    env.sensor.random_on = 1;
    env.trigger_rate = 1.0 / 5.0;
    env.trigger_from = env.crossing;
    env.random_triggers = 1;
    wait_crossings(200);
    foreach (modes[i]) begin
      int start;
      int events_before;
      env.source.push_write(REG_LINK, modes[i]);
      wait_commands();
      start = env.crossing;
      while (env.link.lane_mode != modes[i] && env.crossing < start + 200) @(posedge bx_clk);
      omr_log::check(env.link.lane_mode == modes[i], $sformatf("lane mode %0d not announced by a marker within 200 crossings", modes[i]));
      events_before = env.model.events_checked;
      wait_crossings(180);
      omr_log::check(env.model.events_checked > events_before + 10,
                     $sformatf("only %0d events arrived in lane mode %0d", env.model.events_checked - events_before, modes[i]));
    end
    env.random_triggers = 0;
    wait_crossings(60);
    env.sensor.random_on = 0;
    read_counters();
    drain();
    finish_test(150);
  endtask
