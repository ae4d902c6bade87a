  // Crossings triggered after a BCR at the largest latency lie before the
  // reset, so their header BCID wraps below zero.
  task automatic test_bcid_wrap();
    bit full_wrap;
    int wrapped = 0;
    full_wrap = $test$plusargs("full_wrap");
    bench_start();
    wait_lock();
    write_reg(REG_LATENCY, MAX_LATENCY);
    write_reg(REG_STATUS_PERIOD, 150);
    env.sensor.density = 0.00094;
    env.sensor.random_on = 1;
    env.trigger_rate = 1.0 / 12.0;
    env.trigger_from = env.crossing;
    env.random_triggers = 1;
    wait_crossings(650);
    env.source.push(frame_typed(TI_BCR, 0));
    wait_crossings(5);
    read_reg(REG_BCID);
    wait_crossings(300);
    env.source.push(frame_typed(TI_BCR, 1));
    env.source.push(frame_typed(TI_BCR, 2));
    wait_crossings(250);
    env.source.push(frame_typed(TI_ECR, 0));
    env.source.push(frame_typed(TI_BCR, 3));
    wait_crossings(200);
    read_reg(REG_BCID);
    if (full_wrap) begin
      // run the BCID counter through 65535 without a BCR
      env.trigger_rate = 1.0 / 400.0;
      wait_crossings(65536 - 400);
      env.trigger_rate = 1.0 / 8.0;
      wait_crossings(1200);
    end
    env.random_triggers = 0;
    wait_crossings(MAX_LATENCY + 20);
    env.sensor.random_on = 0;
    read_reg(REG_BCID);
    read_counters();
    drain();
    foreach (env.model.done[i]) if (env.model.done[i].bcid > 65535 - (MAX_LATENCY + 4)) wrapped++;
    omr_log::check(wrapped > 0, "no header BCID wrapped below zero");
    finish_test(80);
  endtask
