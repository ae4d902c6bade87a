  // Everything the bench can change is changed for crossing 0: the first
  // command nibble is the first bit of a sync frame, pixels rise, pulses are
  // held through the release, adc_valid_i pulses with no conversion
  // outstanding and the crossings 0 to 3 are triggered. The register write
  // follows the lock at once.
  task automatic access_after_reset(bit after_rise);
    int latency = MAX_LATENCY;
    int held[$];
    env.random_triggers = 0;
    env.sensor.random_on = 0;
    for (int i = 0; i < 8; i++) void'(hit_at(int'(urand(PIXEL_ROWS)), int'(urand(PIXEL_COLS)), env.crossing + 1, urand_between(40, 80)));
    wait_crossings(3);
    env.preamble = 4;
    reset_assert(after_rise);
    repeat (12) @(negedge clk);
    for (int i = 0; i < 16; i++) void'(hit_at(int'(urand(PIXEL_ROWS)), int'(urand(PIXEL_COLS)), 0, urand_between(2, 12)));
    for (int i = 0; i < 6; i++) void'(hit_at(int'(urand(PIXEL_ROWS)), int'(urand(PIXEL_COLS)), 1, urand_between(2, 12)));
    for (int n = 0; n < 4; n++) omr_log::check(env.source.schedule_trigger(n, latency), $sformatf("no slot for the trigger of crossing %0d", n));
    env.source.push_write(REG_WATCHDOG, 16'h1357);
    env.source.push_read(REG_WATCHDOG);
    env.source.push_read(REG_L1ID);
    env.source.push_read(REG_BCID);
    for (int ch = 0; ch < ADC_CHANNELS; ch++) env.source.push_read(REG_ADC_RESULT_0 + ch);
    reset_release();
    adc_stray = 1;
    omr_log::check(env.crossing == 0, "reset: bench not in crossing 0 after the release");
    wait_commands();
    omr_log::check(env.decoder.lock_count == 1 && env.decoder.locked, "reset: command model did not lock on the first four syncs");
    wait_crossings(latency + 20);
    drain();
    env.sensor.random_on = 1;
    env.trigger_from = env.crossing;
    env.random_triggers = 1;
  endtask

  task automatic test_reset_access();
    bench_start();
    wait_lock();
    write_reg(REG_LATENCY, 100);
    env.sensor.density = 0.002;
    env.sensor.random_on = 1;
    env.trigger_rate = 1.0 / 10.0;
    env.trigger_from = env.crossing;
    env.random_triggers = 1;
    wait_crossings(300);
    access_after_reset(0);
    wait_crossings(200);
    access_after_reset(1);
    wait_crossings(200);
    env.random_triggers = 0;
    wait_crossings(120);
    env.sensor.random_on = 0;
    read_counters();
    drain();
    finish_test(20);
  endtask
