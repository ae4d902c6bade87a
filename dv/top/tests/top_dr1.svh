  // Hits only in core row 0, the one farthest from the periphery, with a
  // trigger in every crossing of a burst. They fall in two core columns, so
  // that regions fill while events stay small.
  task automatic dr1_core_run(int first, int crossings, real density);
    env.sensor.row_low = 0;
    env.sensor.row_high = CORE_SIZE - 1;
    env.sensor.col_low = 0;
    env.sensor.col_high = 2 * CORE_SIZE - 1;
    env.sensor.density = density;
    for (int n = first; n < first + crossings; n++) void'(trigger_at(n));
    while (env.crossing < first - 2) @(posedge bx_clk);
    env.sensor.random_on = 1;
    while (env.crossing < first + crossings + 1) @(posedge bx_clk);
    env.sensor.random_on = 0;
    drain(15000);
  endtask

  // The bursts fill some region buffers, and each is shorter than the
  // latency, so no entry of a burst is read or expires while its edges still
  // arrive. Every burst is read out before the next, which keeps the tag pool
  // and the block FIFO from filling.
  task automatic test_dr1();
    bench_start();
    wait_lock();
    env.buffer_pressure = 1;
    write_reg(REG_LATENCY, 100);
    repeat (4) dr1_core_run(env.crossing + 20, 36, 0.15);
    write_reg(REG_LATENCY, 30);
    repeat (5) dr1_core_run(env.crossing + 20, 24, 0.2);
    read_counters();
    drain();
    finish_test(250);
  endtask
