  // In one region, a pulse that ends in the crossing its untriggered entry
  // expires, fillers that keep the buffer nearly full, and triggered hits
  // around the expiry, including the same pixel firing again.
  task automatic expiry_case(int index, int start, int latency, int fillers);
    int region_row = 2 * ((7 * index) % (PIXEL_ROWS / 2));
    int region_col = 2 * ((13 * index + index / 5) % (PIXEL_COLS / 2));
    int expiry = start + latency + EXPIRY_MARGIN;
    int long_length = expiry - start + urandom_offset(2);
    int late = expiry + urandom_offset(2);
    int again = start + long_length + 1;
    void'(hit_at(region_row, region_col, start, long_length));
    for (int i = 0; i < fillers; i++) void'(hit_at(region_row + 1, region_col + (i % 2), start + 2 + 2 * i, 1));
    if (late != again && hit_at(region_row + 1, region_col + 1, late, urand_between(1, 9))) void'(trigger_at(late));
    if (hit_at(region_row, region_col, again, 3)) void'(trigger_at(again));
    // A triggered long pulse in the next region, a crossing later, so that the
    // first pulse stays untriggered.
    if (hit_at(region_row, (region_col + 2) % PIXEL_COLS, start + 1, long_length)) void'(trigger_at(start + 1));
  endtask

  function automatic int urandom_offset(int range);
    return int'(urand(2 * range + 1)) - range;
  endfunction

  // Cases start EXPIRY_SPACING crossings apart, so that no trigger of one
  // case names the first pulse or a filler of another at latencies 16 and
  // 40. A triggered entry leaves its region by readout, at a time the ports
  // do not show.
  localparam int EXPIRY_SPACING = 31;

  task automatic expiry_run(int latency, int frontend, int cases);
    int base;
    write_reg(REG_LATENCY, latency);
    write_reg(REG_FRONTEND, frontend);
    base = env.crossing + 40;
    for (int i = 0; i < cases; i++) expiry_case(i, base + EXPIRY_SPACING * i, latency, int'(urand(8)));
    wait_crossings(EXPIRY_SPACING * cases + latency + 60);
    drain();
  endtask

  task automatic test_expiry();
    bench_start();
    wait_lock();
    env.buffer_pressure = 1;
    expiry_run(16, 16'h005F, 60);
    expiry_run(16, 16'h0056, 60);
    expiry_run(40, 16'h004F, 40);
    read_counters();
    drain();
    finish_test(150);
  endtask
