  // At the shortest latency the long code of a low region is written just
  // before the token reaches the core, and a short hit waits behind it.
  task automatic dr5_core_pair(int core_row, int core_col, int n);
    int low_region = int'(urand(4));
    int high_region = urand_between(low_region + 4, 15);
    int low_pixel = int'(urand(4));
    int high_pixel = int'(urand(4));
    int long_tot = (urand(3) == 0) ? urand_between(16, 40) : urand_between(12, 15);
    void'(hit_at(record_row(core_row, low_region, low_pixel), record_col(core_col, low_region, low_pixel), n, long_tot));
    void'(hit_at(record_row(core_row, high_region, high_pixel), record_col(core_col, high_region, high_pixel), n, urand_between(1, 3)));
  endtask

  task automatic dr5_run(int frontend, int count);
    int n;
    write_reg(REG_FRONTEND, frontend);
    n = env.crossing + 40;
    for (int i = 0; i < count; i++) begin
      int cores = urand_between(1, 6);
      for (int j = 0; j < cores; j++) dr5_core_pair(int'(urand(CORE_ROWS)), int'(urand(CORE_COLS)), n);
      void'(trigger_at(n));
      n += urand_between(1, 6);
    end
    wait_crossings(n - env.crossing + 60);
    drain();
  endtask

  task automatic test_dr5();
    bench_start();
    wait_lock();
    write_reg(REG_LATENCY, MIN_LATENCY);
    dr5_run(16'h005F, 120);
    dr5_run(16'h004F, 60);
    dr5_run(16'h0050, 60);
    dr5_run(16'h0048, 40);
    read_counters();
    drain();
    finish_test(250);
  endtask
