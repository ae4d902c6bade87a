  // Seven entries of one region are held by untriggered hits. A large hit
  // takes the last entry in crossing n, and its small time-walk partner in
  // n+1 finds the buffer full.
  task automatic lf1_case(int row, int col, int n);
    int first = n - 2 * (BUFFER_DEPTH - 1);
    int large_pixel = (BUFFER_DEPTH - 1) % 4;
    int partner_pixel = BUFFER_DEPTH % 4;
    for (int k = 0; k < BUFFER_DEPTH - 1; k++) void'(hit_at(row + (k % 4) / 2, col + k % 2, first + 2 * k, 3));
    omr_log::check(hit_at(row + large_pixel / 2, col + large_pixel % 2, n, 6), "lf1: large hit not placed");
    omr_log::check(hit_at(row + partner_pixel / 2, col + partner_pixel % 2, n + 1, 1), "lf1: small partner not placed");
    omr_log::check(trigger_at(first), "lf1: no slot for the trigger of the first filler");
    for (int x = n - 1; x <= n + 2; x++) omr_log::check(trigger_at(x), $sformatf("lf1: no slot for the trigger of crossing %0d", x));
  endtask

  function automatic void lf1_expect(int n, lost_pred_e expected, string what);
    omr_log::check(env.lost_flag.judged.exists(n), $sformatf("lf1: no event of crossing %0d was judged (%s)", n, what));
    if (env.lost_flag.judged.exists(n))
      omr_log::check(env.lost_flag.judged[n] == expected, $sformatf("lf1: the model judges crossing %0d as %s, the stimulus intends %s (%s)", n,
                                                                     env.lost_flag.judged[n].name(), expected.name(), what));
  endfunction

  task automatic lf1_run(int row, int col, bit association);
    int n = env.crossing + 50;
    int lost_before = env.model.lost_certain;
    lf1_case(row, col, n);
    wait_until_crossing(n + env.model.latency_now() + 20);
    drain();
    omr_log::check(env.model.lost_certain == lost_before + 1, $sformatf("lf1: %0d hits certainly lost, expected one", env.model.lost_certain - lost_before));
    lf1_expect(n - 2 * (BUFFER_DEPTH - 1), LOST_FORBIDDEN, "first filler");
    lf1_expect(n - 1, LOST_FORBIDDEN, "crossing before the large hit");
    lf1_expect(n, association ? LOST_REQUIRED : LOST_FORBIDDEN, "large hit");
    lf1_expect(n + 1, LOST_REQUIRED, "lost partner");
    lf1_expect(n + 2, LOST_FORBIDDEN, "crossing after the partner");
  endtask

  task automatic test_lf1();
    bench_start();
    wait_lock();
    write_reg(REG_LATENCY, 100);
    lf1_run(6, 10, 1);
    write_reg(REG_FRONTEND, 16'h004F);
    lf1_run(24, 40, 0);
    omr_log::check(env.lost_flag.required >= 3 && env.lost_flag.forbidden >= 7,
                   $sformatf("lf1: %0d flags required and %0d forbidden", env.lost_flag.required, env.lost_flag.forbidden));
    read_counters();
    drain();
    finish_test(10);
  endtask
