  // Regions that get an edge in each of BUFFER_DEPTH + 3 consecutive crossings
  // lose the last three. The crossings around each loss are triggered, on top
  // of random traffic with a trigger in about every fourth crossing. A probe
  // edge two crossings after the first entry expires meets the model's expiry
  // window, so its flag is open and, when clear, its hit is required.
  task automatic fill_regions(int regions, int first, int spread, bit probe);
    for (int i = 0; i < regions; i++) begin
      int row = 2 * int'(urand(PIXEL_ROWS / 2));
      int col = 2 * int'(urand(PIXEL_COLS / 2));
      int start = first + int'(urand(spread));
      for (int k = 0; k < BUFFER_DEPTH + 3; k++) void'(hit_at(row + k % 2, col + (k / 2) % 2, start + k, urand_between(1, 2)));
      for (int k = BUFFER_DEPTH - 1; k < BUFFER_DEPTH + 4; k++) void'(trigger_at(start + k));
      if (probe && hit_at(row, col, start + env.model.latency_now() + EXPIRY_MARGIN + 2, 2))
        void'(trigger_at(start + env.model.latency_now() + EXPIRY_MARGIN + 2));
    end
  endtask

  // Hits pause while FRONTEND changes, because a new threshold or time-walk
  // enable could still move a hit between two untriggered entries.
  task automatic fill_round(int frontend, int regions, bit probe = 0);
    int first;
    env.sensor.random_on = 0;
    wait_crossings(env.model.latency_now() + 20);
    write_reg(REG_FRONTEND, frontend);
    env.sensor.random_on = 1;
    first = env.crossing + 40;
    fill_regions(regions, first, 60, probe);
    wait_until_crossing(first + 60 + env.model.latency_now() + 20);
  endtask

  task automatic test_buffer_fill();
    int lost_before;
    int judged;
    bench_start();
    wait_lock();
    env.buffer_pressure = 1;
    write_reg(REG_LATENCY, 60);
    lost_before = env.model.lost_certain;
    env.trigger_rate = 1.0 / 4.0;
    env.sensor.density = 0.00094;
    env.sensor.random_on = 1;
    env.trigger_from = env.crossing;
    env.random_triggers = 1;
    fill_round(16'h005F, 6);
    fill_round(16'h004F, 6);
    fill_round(16'h00B8, 6);
    fill_round(16'h005F, 8, 1);
    wait_crossings(80);
    env.random_triggers = 0;
    wait_crossings(20);
    env.sensor.random_on = 0;
    drain();
    judged = env.lost_flag.required + env.lost_flag.forbidden;
    omr_log::check(env.model.lost_certain > lost_before, "buffer fill: no leading edge found the buffer full");
    omr_log::check(env.lost_flag.required > 0 && env.lost_flag.forbidden > 0,
                   $sformatf("buffer fill: %0d flags required and %0d forbidden", env.lost_flag.required, env.lost_flag.forbidden));
    omr_log::check(10 * judged >= 9 * env.model.events_checked,
                   $sformatf("buffer fill: %0d of %0d flags judged", judged, env.model.events_checked));
    read_counters();
    drain();
    finish_test(100);
  endtask
