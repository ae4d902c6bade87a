  task automatic test_dr7();
    int latencies[$] = '{120, 300, 16, 200, 499, 64, 40, 350};
    bench_start();
    wait_lock();
    env.sensor.density = 0.00094;
    env.sensor.random_on = 1;
    env.trigger_rate = 1.0 / 20.0;
    env.trigger_from = env.crossing;
    env.random_triggers = 1;
    wait_crossings(600);
    foreach (latencies[i]) begin
      env.source.push_write(REG_LATENCY, latencies[i]);
      env.source.push_read(REG_LATENCY);
      wait_crossings(latencies[i] + 150);
    end
    env.random_triggers = 0;
    wait_crossings(400);
    env.sensor.random_on = 0;
    read_counters();
    drain();
    finish_test(150);
  endtask
