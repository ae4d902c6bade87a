  // The reset falls while a register write is half sent, triggers are
  // pending, events are in the matrix and the lanes carry data.
  task automatic reset_busy(int hold_clocks);
    int start = env.crossing;
    int blocks = env.link.data_blocks;
    bit busy = 0;
    for (int i = 0; i < 12; i++) void'(hit_at(int'(urand(PIXEL_ROWS)), int'(urand(PIXEL_COLS)), env.crossing + 2, urand_between(30, 60)));
    env.source.push_write(REG_WATCHDOG, 16'h2345);
    env.source.push_read(REG_LATENCY);
    env.source.push_read(REG_WATCHDOG);
    while (!busy && env.crossing < start + 400) begin
      @(posedge bx_clk);
      busy = env.source.current_is_flexible && env.model.expected.size() >= 2 && env.source.slot_frame.num() > 0 && env.link.data_blocks != blocks;
      blocks = env.link.data_blocks;
    end
    omr_log::check(busy, "reset: traffic never had every part busy");
    repeat (urand(8)) @(negedge clk);
    env.random_triggers = 0;
    env.preamble = 6;
    chip_reset(hold_clocks, urand(2));

    // register values and counters start again
    env.source.push_read(REG_WATCHDOG);
    env.source.push_read(REG_LATENCY);
    env.source.push_read(REG_EVENT_LIMIT);
    env.source.push_read(REG_LINK);
    env.source.push_read(REG_L1ID);
    wait_commands();
    env.trigger_from = env.crossing;
    env.random_triggers = 1;
  endtask

  task automatic test_reset();
    bench_start();
    wait_lock();
    // After each reset the latency is back at 500 crossings, long enough at
    // twice the main density for some regions to fill.
    env.buffer_pressure = 1;
    write_reg(REG_LATENCY, 100);
    write_reg(REG_EVENT_LIMIT, 777);
    write_reg(REG_LINK, 1);
    env.sensor.density = 0.002;
    env.sensor.random_on = 1;
    env.trigger_rate = 1.0 / 8.0;
    env.trigger_from = env.crossing;
    env.random_triggers = 1;
    wait_crossings(400);
    reset_busy(24);
    wait_crossings(600);
    write_reg(REG_LATENCY, 60);
    wait_crossings(200);
    reset_busy(3);
    wait_crossings(600);
    env.random_triggers = 0;
    wait_crossings(120);
    env.sensor.random_on = 0;
    read_counters();
    drain();
    finish_test(40);
  endtask
