  // Four consecutive crossings of one region each get a hit, the first two
  // long, the third small enough to join the second, the last past the limit.
  task automatic burst_case(int first, int regions);
    for (int i = 0; i < regions; i++) begin
      int row = 2 * int'(urand(PIXEL_ROWS / 2));
      int col = 2 * int'(urand(PIXEL_COLS / 2));
      void'(hit_at(row, col, first, urand_between(9, 14)));
      void'(hit_at(row, col + 1, first + 1, urand_between(3, 13)));
      void'(hit_at(row + 1, col, first + 2, urand_between(1, 2)));
      void'(hit_at(row + 1, col + 1, first + 3, urand_between(12, 24)));
    end
    for (int k = 0; k < 4; k++) void'(trigger_at(first + k));
  endtask

  task automatic burst_run(int latency, int count);
    int first;
    write_reg(REG_LATENCY, latency);
    // one trigger frame covers all four crossings
    first = env.crossing + 40;
    while (env.source.slot_last_crossing(floor_div(first + latency, 4)) - latency != first) first++;
    for (int i = 0; i < count; i++) begin
      burst_case(first, urand_between(4, 30));
      if (i % 3 == 0) for (int k = 0; k < 4; k++) for (int j = 0; j < 6; j++) env.sensor.add_cluster(env.global_crossing - env.crossing + first + k);
      first += 24;
    end
    wait_crossings(24 * count + latency + 80);
    drain();
  endtask

  task automatic test_burst();
    bench_start();
    wait_lock();
    burst_run(16, 24);
    burst_run(60, 18);
    write_reg(REG_FRONTEND, 16'h00B8);
    burst_run(16, 18);
    read_counters();
    drain();
    finish_test(180);
  endtask
