  // Hits anywhere in core row 0, the one farthest from the periphery, with a
  // trigger in every crossing of one long run.
  task automatic dry_core_run(int first, int crossings, real density);
    env.sensor.row_low = 0;
    env.sensor.row_high = CORE_SIZE - 1;
    env.sensor.col_low = 0;
    env.sensor.col_high = PIXEL_COLS - 1;
    env.sensor.density = density;
    for (int n = first; n < first + crossings; n++) void'(trigger_at(n));
    while (env.crossing < first - 2) @(posedge bx_clk);
    env.sensor.random_on = 1;
    while (env.crossing < first + crossings + 1) @(posedge bx_clk);
    env.sensor.random_on = 0;
    drain(15000);
  endtask

  // An event of core row 0 takes about five blocks, and four lanes send two
  // blocks per crossing, so the output falls behind, holds its events open
  // and runs the tag pool dry while the regions fill. Each run is longer than
  // the latency, so entries are read and released while edges still arrive.
  task automatic test_dr1_tags_dry();
    bench_start();
    wait_lock();
    env.buffer_pressure = 1;
    env.tag_pressure = 1;
    write_reg(REG_LATENCY, 100);
    dry_core_run(env.crossing + 20, 160, 0.02);
    write_reg(REG_LATENCY, 30);
    dry_core_run(env.crossing + 20, 120, 0.05);
    read_counters();
    drain();
    finish_test(250);
  endtask
