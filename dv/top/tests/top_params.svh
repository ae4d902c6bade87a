  // One region per case gets a leading edge in each of BUFFER_DEPTH + 3
  // consecutive crossings, so the last ones find every entry taken.
  task automatic params_fill(int regions);
    int first = env.crossing + 40;
    int lost_before = env.model.lost_certain;
    env.buffer_pressure = 1;
    while (env.source.slot_last_crossing(floor_div(first + env.model.latency_now(), 4)) - env.model.latency_now() != first) first++;
    for (int i = 0; i < regions; i++) begin
      int row = 2 * int'(urand(PIXEL_ROWS / 2));
      int col = 2 * int'(urand(PIXEL_COLS / 2));
      for (int k = 0; k < BUFFER_DEPTH + 3; k++) void'(hit_at(row + k % 2, col + (k / 2) % 2, first + k, urand_between(1, 2)));
    end
    for (int k = 0; k < 4; k++) void'(trigger_at(first + k));
    for (int k = BUFFER_DEPTH - 1; k < BUFFER_DEPTH + 3; k++) void'(trigger_at(first + k));
    wait_crossings(BUFFER_DEPTH + 60 + env.model.latency_now());
    drain();
    omr_log::check(env.model.lost_certain > lost_before, "buffer fill: no leading edge found the buffer full");
  endtask

  // An event with a hit on every pixel fills the block FIFO of one lane, so
  // the events of a trigger in every crossing behind it stay open and the tag
  // pool runs dry long before that event can close.
  task automatic params_storm(int crossings, int hits_per_crossing);
    int first;
    int empty_before = env.model.empty_events;
    env.tag_pressure = 1;
    write_reg(REG_MARKER_PERIOD, 64);
    write_reg(REG_LINK, 0);
    while (env.link.lane_mode != 0) @(posedge bx_clk);
    first = env.crossing + 30;
    hit_every_pixel(first - 1, 2);
    void'(trigger_at(first - 1));
    for (int n = first; n < first + crossings; n++) begin
      for (int i = 0; i < hits_per_crossing; i++) void'(hit_at(int'(urand(PIXEL_ROWS)), int'(urand(PIXEL_COLS)), n, urand_between(3, 8)));
      void'(trigger_at(n));
    end
    wait_crossings(crossings + env.model.latency_now() + 40);
    drain(20000);
    omr_log::check(env.model.empty_events > empty_before, "trigger storm: the tag pool never ran dry");
    write_reg(REG_LINK, 2);
    write_reg(REG_MARKER_PERIOD, 1024);
  endtask

  // Latency writes below and above the legal range store the nearest limit.
  task automatic params_latency(int value, int triggers);
    env.source.push_write(REG_LATENCY, value);
    env.source.push_read(REG_LATENCY);
    wait_commands();
    random_traffic(triggers, 0.002);
    drain();
  endtask

  task automatic test_params();
    int triggers;
    if (!$value$plusargs("triggers=%d", triggers)) triggers = 40;
    bench_start();
    wait_lock();
    env.trigger_rate = 1.0 / 8.0;
    params_latency(60, triggers);
    params_fill(24);
    // The event-order FIFO coalesces before 64 tags are in use.
    if (NUM_TAGS < 32) params_storm(20, 4);
    params_latency(5, 12);
    params_latency(MAX_LATENCY + 100, 6);
    params_latency(MIN_LATENCY, 6);
    read_counters();
    drain();
    finish_test(triggers);
  endtask
