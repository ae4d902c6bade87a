  task automatic test_large();
    int triggers;
    int n;
    if (!$value$plusargs("triggers=%d", triggers)) triggers = 30;
    bench_start();
    wait_lock();
    write_reg(REG_LATENCY, 60);
    // corners of the matrix
    n = env.crossing + 30;
    void'(hit_at(0, 0, n, 5));
    void'(hit_at(PIXEL_ROWS - 1, PIXEL_COLS - 1, n, 6));
    void'(hit_at(0, PIXEL_COLS - 1, n, 7));
    void'(hit_at(PIXEL_ROWS - 1, 0, n, 8));
    void'(trigger_at(n));
    wait_crossings(10);
    random_traffic(triggers, 0.00094);
    drain();
    read_counters();
    drain();
    finish_test(triggers / 2);
  endtask
