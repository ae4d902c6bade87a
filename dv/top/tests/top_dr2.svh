  // Pairs of ToT values around the association threshold, in the same region
  // in consecutive crossings, and a control pair in the neighbouring region.
  task automatic threshold_pairs(int threshold, bit enable);
    int n = env.crossing + 40;
    int index = 0;
    write_reg(REG_FRONTEND, (threshold << 5) | (int'(enable) << 4) | 15);
    n = env.crossing + 40;
    for (int a = threshold - 1; a <= threshold + 2; a++) begin
      for (int b = threshold - 1; b <= threshold + 1; b++) begin
        for (int repeat_index = 0; repeat_index < 3; repeat_index++) begin
          int row = 2 * ((index * 5) % (PIXEL_ROWS / 2));
          int col = 2 * ((index * 3 + index / 11) % (PIXEL_COLS / 2));
          index++;
          if (a < 1 || b < 1) continue;
          void'(hit_at(row, col, n, a));
          void'(hit_at(row + 1, col + 1, n + 1, b));
          if (repeat_index == 1) void'(hit_at(row, col + 1, n, 1));
          if (repeat_index == 2) void'(hit_at(row, (col + 2) % PIXEL_COLS, n + 1, b));
          void'(trigger_at(n));
          void'(trigger_at(n + 1));
          n += 5;
        end
      end
    end
    wait_crossings(n - env.crossing + 60);
    drain();
  endtask

  task automatic test_dr2();
    bench_start();
    wait_lock();
    write_reg(REG_LATENCY, 24);
    threshold_pairs(2, 1);
    threshold_pairs(5, 1);
    threshold_pairs(1, 1);
    threshold_pairs(8, 1);
    threshold_pairs(5, 0);
    read_counters();
    drain();
    finish_test(200);
  endtask
