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
    omr_log::check(env.sensor.phases_covered(), $sformatf("sensor: edges in phases 0 to 7, rising %s, falling %s", env.sensor.phase_counts(1),
                                                                env.sensor.phase_counts(0)));
    omr_log::check(env.no_sample_judged > 0, $sformatf("sensor: none of %0d pulses without a sample fell in or after a judged crossing",
                                                      env.sensor.no_sample_pulses));
    finish_test(triggers / 2);
  endtask
