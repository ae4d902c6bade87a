  // Crossing n gets one hit in each of `records` distinct regions, so its
  // event holds exactly that many records.
  function automatic void limit_fill(int n, int records);
    int region_count = (PIXEL_ROWS / 2) * (PIXEL_COLS / 2);
    int order[$];
    for (int i = 0; i < region_count; i++) order.push_back(i);
    order.shuffle();
    for (int i = 0; i < records; i++) begin
      int row = 2 * (order[i] / (PIXEL_COLS / 2)) + int'(urand(2));
      int col = 2 * (order[i] % (PIXEL_COLS / 2)) + int'(urand(2));
      omr_log::check(hit_at(row, col, n, urand_between(3, 14)), $sformatf("event limit: pixel %0d %0d busy", row, col));
    end
  endfunction

  // One event of `records` records under `limit`, judged from its trailer.
  task automatic limit_case(int records, int limit);
    int n;
    bit found = 0;
    write_reg(REG_EVENT_LIMIT, limit);
    n = env.crossing + 20;
    limit_fill(n, records);
    omr_log::check(trigger_at(n), $sformatf("event limit: no slot for the trigger of crossing %0d", n));
    wait_crossings(env.model.latency_now() + 40);
    drain(20000);
    foreach (env.model.done[i]) begin
      omr_exp_event item = env.model.done[i];
      int expected_count = (limit != 0 && records > limit) ? limit : records;
      if (item.n != n) continue;
      found = 1;
      omr_log::check(!item.empty, $sformatf("event limit %0d: event of crossing %0d is empty", limit, n));
      omr_log::check(item.records == expected_count, $sformatf("event limit %0d: trailer counts %0d records of %0d, expected %0d", limit, item.records,
                                                               records, expected_count));
      omr_log::check(item.truncated == (limit != 0 && records > limit),
                     $sformatf("event limit %0d: truncated flag %0d with %0d records", limit, item.truncated, records));
    end
    omr_log::check(found, $sformatf("event limit %0d: event of crossing %0d never arrived", limit, n));
  endtask

  task automatic test_event_limit();
    int records;
    if (!$value$plusargs("records=%d", records)) records = 600;
    bench_start();
    wait_lock();
    write_reg(REG_LATENCY, 40);
    limit_case(records, records - 1);
    limit_case(records, records);
    limit_case(records, records + 1);
    limit_case(records, 0);
    limit_case(records / 2, 1);
    limit_case(records, 16'hFFFF);
    env.source.push_read(REG_EVENT_LIMIT);
    read_counters();
    drain();
    finish_test(6);
  endtask

  task automatic test_large_event();
    int records;
    if (!$value$plusargs("records=%d", records)) records = 4500;
    bench_start();
    wait_lock();
    write_reg(REG_LATENCY, 40);
    limit_case(records, 0);
    read_counters();
    drain();
    finish_test(1);
  endtask
