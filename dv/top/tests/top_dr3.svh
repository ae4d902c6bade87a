  // A backlog of large events on one lane holds triggered entries in the
  // matrix while hits with the same stamp arrive 512 crossings later.
  task automatic test_dr3();
    int first;
    int n;
    int row;
    int col;
    bench_start();
    wait_lock();
    write_reg(REG_MARKER_PERIOD, 64);
    write_reg(REG_LINK, 0);
    write_reg(REG_LATENCY, MAX_LATENCY);
    while (env.link.lane_mode != 0 && env.crossing < 3000) @(posedge bx_clk);
    omr_log::check(env.link.lane_mode == 0, "lane mode one never reached the link");

    first = env.crossing + 30;
    for (n = first; n < first + 20; n++) begin
      for (int i = 0; i < 90; i++) void'(hit_at(int'(urand(PIXEL_ROWS)), int'(urand(PIXEL_COLS)), n, urand_between(1, 8)));
      void'(trigger_at(n));
    end
    for (int i = 0; i < 8; i++) begin
      n = first + 22 + 3 * i;
      row = 2 * int'(urand(PIXEL_ROWS / 2));
      col = 2 * int'(urand(PIXEL_COLS / 2));
      void'(hit_at(row, col, n, 4));
      void'(hit_at(row + 1, col, n, 7));
      omr_log::check(trigger_at(n), $sformatf("no slot for the trigger of crossing %0d", n));
      void'(hit_at(row, col, n + 512, 5));
      void'(hit_at(row + 1, col + 1, n + 512, 3));
      void'(hit_at(row, col + 1, n + 511, 9));
      void'(hit_at(row + 1, col, n + 513, 6));
      if (i % 2 == 0) omr_log::check(trigger_at(n + 512), $sformatf("no slot for the trigger of crossing %0d", n + 512));
      if (i % 4 == 0) omr_log::check(trigger_at(n + 513), $sformatf("no slot for the trigger of crossing %0d", n + 513));
    end
    wait_crossings(first + 560 - env.crossing);
    drain(20000);
    omr_log::check(env.model.event_latency_max > 520, $sformatf("output backlog reached only %0d crossings", env.model.event_latency_max));
    read_counters();
    drain();
    finish_test(25);
  endtask
