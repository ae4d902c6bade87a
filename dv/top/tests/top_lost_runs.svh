  // An event with a hit on almost every pixel holds the builder on one lane,
  // and a trigger in every crossing behind it runs the tag pool dry and then
  // fills the event-order FIFO, as in top_dr8. A few regions stay out of every
  // tagged event. They take untriggered edges in consecutive crossings, which
  // expire at a known stamp, so their losses are certain and land in empty
  // events with a descriptor of their own and inside run entries.
  localparam int LOST_RUNS_STORM = 250;

  typedef enum int {
    LOST_RUNS_OWN,  // empty events with a descriptor of their own
    LOST_RUNS_RUN,  // events of a run entry
    LOST_RUNS_EDGE  // losses on both sides of the first run entry
  } lost_runs_kind_e;

  typedef struct {
    int offset;  // crossing of the first edge, after the large event
    int edges;
    lost_runs_kind_e kind;
    int row;
    int col;
  } lost_runs_fill_t;

  bit lost_runs_kept[int];  // regions kept out of the tagged events, by region number
  int lost_runs_certain;  // edges the fills must lose

  function automatic int lost_runs_region(int row, int col);
    return (row / 2) * (PIXEL_COLS / 2) + col / 2;
  endfunction

  // top-left pixel of a region not yet kept
  function automatic void lost_runs_pick(output int row, output int col);
    do begin
      row = 2 * int'(urand(PIXEL_ROWS / 2));
      col = 2 * int'(urand(PIXEL_COLS / 2));
    end while (lost_runs_kept.exists(lost_runs_region(row, col)));
    lost_runs_kept[lost_runs_region(row, col)] = 1;
  endfunction

  function automatic bit lost_runs_hit(int row, int col, int n, int length);
    if (lost_runs_kept.exists(lost_runs_region(row, col))) return 0;
    return hit_at(row, col, n, length);
  endfunction

  // latest event of crossing n, null when none arrived
  function automatic omr_exp_event lost_runs_event(int n);
    omr_exp_event found = null;
    foreach (env.model.done[i]) if (env.model.done[i].n == n && env.model.done[i].received) found = env.model.done[i];
    return found;
  endfunction

  // A run carries the OR of its events, so an event of a run is judged alone
  // only where it reads a loss itself.
  function automatic void lost_runs_expect(int n, bit flag, lost_runs_kind_e kind, string what, bit alone = 1);
    omr_exp_event item = lost_runs_event(n);
    if (item == null || item.rx == null) begin
      omr_log::error($sformatf("lost runs: no event of crossing %0d (%s)", n, what));
      return;
    end
    omr_log::check(item.empty && (kind == LOST_RUNS_EDGE || item.coalesced == (kind == LOST_RUNS_RUN)),
                   $sformatf("lost runs: event of crossing %0d is empty %0d coalesced %0d, the stimulus intends %s (%s)", n, item.empty, item.coalesced,
                             kind.name(), what));
    omr_log::check(!alone || env.lost_flag.judged.exists(n) && env.lost_flag.judged[n] == (flag ? LOST_REQUIRED : LOST_FORBIDDEN),
                   $sformatf("lost runs: the model does not judge crossing %0d as the stimulus intends (%s)", n, what));
    omr_log::check(item.rx.lost == flag, $sformatf("lost runs: event of crossing %0d carries lost %0d, expected %0d (%s)", n, item.rx.lost, flag, what));
  endfunction

  // Crossing of the last event decided before the frame of a mark, or of the
  // first one decided after it. The frame's slot takes the triggers of four
  // crossings from mark to mark+6.
  function automatic int lost_runs_beside(int mark, bit after);
    int decision = -1;
    int found = -1;
    foreach (env.model.ecr_decisions[i])
      if (decision < 0 && env.model.ecr_decisions[i] >= mark + env.model.latency_now()) decision = env.model.ecr_decisions[i];
    foreach (env.model.done[i]) begin
      omr_exp_event item = env.model.done[i];
      if (item.n < mark - 10 || item.n > mark + 20) continue;
      if (!after && item.d < decision) found = item.n;
      if (after && item.d > decision && found < 0) found = item.n;
    end
    return found;
  endfunction

  task automatic lost_runs_round(bit tw_enable);
    int marks[$] = '{75, 125, 160, 180, 225};
    int kinds[$] = '{TI_BCR, TI_ECR, TI_BCR, TI_ECR, TI_BCR};
    lost_runs_fill_t fills[$];
    int first = env.crossing + 30;
    int latency = env.model.latency_now();

    // The first run entry opens near crossing 57 after the large event, and
    // each frame of marks closes a run, its slot leaving the next seven
    // crossings untriggered. Only the runs that the two ECR frames open end
    // without a loss.
    fills.push_back('{38, BUFFER_DEPTH + 2, LOST_RUNS_OWN, 0, 0});
    fills.push_back('{47, BUFFER_DEPTH + 3, LOST_RUNS_EDGE, 0, 0});
    fills.push_back('{96, BUFFER_DEPTH + 2, LOST_RUNS_RUN, 0, 0});
    fills.push_back('{140, BUFFER_DEPTH, LOST_RUNS_RUN, 0, 0});
    fills.push_back('{170, BUFFER_DEPTH + 2, LOST_RUNS_RUN, 0, 0});
    fills.push_back('{232, BUFFER_DEPTH + 2, LOST_RUNS_RUN, 0, 0});
    lost_runs_kept.delete();
    foreach (fills[i]) begin
      int row;
      int col;
      lost_runs_pick(row, col);
      fills[i].row = row;
      fills[i].col = col;
    end

    // Large event, the frames that close runs, then the storm. A run opened
    // after a BCR starts with the same BCID after every BCR, so BCR and ECR
    // take turns and neighbouring runs differ in their BCID.
    for (int r = 0; r < PIXEL_ROWS; r++) for (int c = 0; c < PIXEL_COLS; c++) void'(lost_runs_hit(r, c, first, 2));
    omr_log::check(trigger_at(first), "lost runs: no slot for the trigger of the large event");
    foreach (marks[i]) begin
      int slot = floor_div(first + marks[i] + latency, 4);
      while (!env.source.schedule_frame(slot, frame_typed(kinds[i], 0))) slot++;
    end
    for (int n = first + 1; n <= first + LOST_RUNS_STORM; n++) begin
      bit triggered = trigger_at(n);
      for (int i = 0; i < 2; i++) void'(lost_runs_hit(int'(urand(PIXEL_ROWS)), int'(urand(PIXEL_COLS)), n, urand_between(1, 6)));
      foreach (fills[j])
        if (n >= first + fills[j].offset && n < first + fills[j].offset + fills[j].edges)
          omr_log::check(triggered, $sformatf("lost runs: no slot for the trigger of crossing %0d", n));
    end

    // The pixels of a region take turns, and the pulses stay at or below the
    // time-walk threshold, so no hit moves between the entries.
    foreach (fills[i])
      for (int k = 0; k < fills[i].edges; k++)
        omr_log::check(hit_at(fills[i].row + k % 2, fills[i].col + (k / 2) % 2, first + fills[i].offset + k, urand_between(1, 2)),
                       $sformatf("lost runs: fill edge %0d of region row %0d column %0d not placed", k, fills[i].row, fills[i].col));

    wait_crossings(first + LOST_RUNS_STORM + 50 - env.crossing);
    write_reg(REG_LINK, 2);
    drain(20000);

    // verdicts the stimulus intends
    foreach (fills[i]) begin
      int last = first + fills[i].offset + fills[i].edges - 1;
      int own = 0;
      int runs = 0;
      string what = $sformatf("fill of %0d edges from crossing %0d", fills[i].edges, first + fills[i].offset);
      if (fills[i].edges <= BUFFER_DEPTH) begin
        for (int n = first + fills[i].offset; n <= last; n++) lost_runs_expect(n, 0, fills[i].kind, what);
        continue;
      end
      lost_runs_certain += fills[i].edges - BUFFER_DEPTH;
      for (int n = first + fills[i].offset + BUFFER_DEPTH; n <= last; n++) begin
        omr_exp_event item = lost_runs_event(n);
        lost_runs_expect(n, 1, fills[i].kind, what);
        if (item != null && item.coalesced) runs++;
        else if (item != null) own++;
      end
      if (fills[i].kind == LOST_RUNS_EDGE)
        omr_log::check(own > 0 && runs > 0, $sformatf("lost runs: %0d losses in events of their own and %0d in runs, the %s should meet both", own, runs, what));
      // Event n also reads bit n+1 while tw_enable is set. A run carries the OR.
      if (fills[i].kind == LOST_RUNS_OWN)
        lost_runs_expect(first + fills[i].offset + BUFFER_DEPTH - 1, tw_enable, LOST_RUNS_OWN, {what, ", crossing before the first loss"});
    end

    // The closure keeps the flag of a lossy run from the run after it.
    lost_runs_expect(lost_runs_beside(first + marks[3], 0), 1, LOST_RUNS_RUN, "last event before the ECR that ends a lossy run", 0);
    lost_runs_expect(lost_runs_beside(first + marks[3], 1), 0, LOST_RUNS_RUN, "first event after the ECR that ends a lossy run");
    lost_runs_expect(lost_runs_beside(first + marks[4], 0), 0, LOST_RUNS_RUN, "last event before the BCR that opens a lossy run");
    lost_runs_expect(lost_runs_beside(first + marks[4], 1), 1, LOST_RUNS_RUN, "first event after the BCR that opens a lossy run", 0);
  endtask

  task automatic test_lost_runs();
    int lost_before;
    bench_start();
    wait_lock();
    env.tag_pressure = 1;
    env.buffer_pressure = 1;
    write_reg(REG_MARKER_PERIOD, 64);
    write_reg(REG_LATENCY, 40);
    lost_before = env.model.lost_certain;
    for (int round = 0; round < 2; round++) begin
      int start;
      // tw_enable set in the first round and clear in the second
      write_reg(REG_FRONTEND, (round == 0) ? 16'h005F : 16'h004F);
      write_reg(REG_LINK, 0);
      start = env.crossing;
      while (env.link.lane_mode != 0 && env.crossing < start + 3000) @(posedge bx_clk);
      omr_log::check(env.link.lane_mode == 0, "lane mode one never reached the link");
      wait_crossings(env.model.latency_now() + 20);
      lost_runs_round(round == 0);
    end
    env.model.resolve_all(env.model.now - 17);
    omr_log::check(env.model.lost_certain - lost_before == lost_runs_certain,
                   $sformatf("lost runs: the model holds %0d certain losses, the fills make %0d", env.model.lost_certain - lost_before, lost_runs_certain));
    omr_log::check(env.model.coalesced_events > 0 && env.lost_flag.required > 0,
                   $sformatf("lost runs: %0d coalesced events, %0d flags required", env.model.coalesced_events, env.lost_flag.required));
    omr_log::check(env.lost_flag.open_config == 0 && env.lost_flag.open_loss == 0,
                   $sformatf("lost runs: %0d lost flags left open by configuration and %0d by losses, every run must be judged", env.lost_flag.open_config,
                             env.lost_flag.open_loss));
    read_counters();
    drain();
    finish_test(400);
  endtask
