  task automatic test_main();
    int triggers;
    real density;
    if (!$value$plusargs("triggers=%d", triggers)) triggers = 300;
    if (!$value$plusargs("density=%f", density)) density = 0.00094;
    bench_start();
    wait_lock();
    write_reg(REG_STATUS_PERIOD, 700);
    random_traffic(triggers, density);
    drain();
    read_counters();
    drain();
    finish_test(triggers / 2);
  endtask
