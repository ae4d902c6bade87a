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

  // A threshold write acts on a pair that is still waiting, so a hit that
  // was not small under the old threshold moves once it is under the new one.
  task automatic threshold_write();
    int row = 2 * int'(urand(PIXEL_ROWS / 2));
    int col = 2 * int'(urand(PIXEL_COLS / 2));
    int n;
    int large_l1id = -1;
    omr_hit small_hit = null;
    write_reg(REG_LATENCY, 60);
    write_reg(REG_FRONTEND, (2 << 5) | (1 << 4) | 15);
    n = env.crossing + 10;
    void'(hit_at(row, col, n, 10));
    void'(hit_at(row + 1, col + 1, n + 1, 4));
    void'(trigger_at(n));
    void'(trigger_at(n + 1));
    wait_until_crossing(n + 8);
    write_reg(REG_FRONTEND, (6 << 5) | (1 << 4) | 15);
    omr_log::check(env.crossing < n + 50, "threshold write: decided after the pair was triggered");
    wait_crossings(100);
    drain();
    foreach (env.model.done[i]) if (env.model.done[i].n == n && !env.model.done[i].empty) large_l1id = env.model.done[i].l1id;
    foreach (env.model.entries_at[n+1][i])
      foreach (env.model.entries_at[n+1][i].hits[j])
        if (env.model.entries_at[n+1][i].hits[j].row == row + 1 && env.model.entries_at[n+1][i].hits[j].col == col + 1)
          small_hit = env.model.entries_at[n+1][i].hits[j];
    omr_log::check(small_hit != null && large_l1id >= 0 && small_hit.seen == 1 && small_hit.seen_l1id == large_l1id,
                   "threshold write: the hit of ToT 4 did not move into the event of the large hit after the threshold went from 2 to 6");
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
    threshold_write();
    read_counters();
    drain();
    finish_test(200);
  endtask
