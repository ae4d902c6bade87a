  // An event with a hit on every pixel fills the block FIFO and holds the
  // builder, for about 300 crossings on one lane and 70 on four. Behind it a
  // trigger in every crossing takes the other tags, and the ECR falls while
  // all of them are in flight. The storm ends before the large event can
  // close, so no tag or descriptor is freed while a decision is made.
  task automatic flood(int crossings, int hits_per_crossing, int ecr_offset);
    int first = env.crossing + 30;
    int ecr_slot = -1;
    hit_every_pixel(first, 2);
    for (int n = first + 1; n < first + crossings; n++)
      for (int i = 0; i < hits_per_crossing; i++) void'(hit_at(int'(urand(PIXEL_ROWS)), int'(urand(PIXEL_COLS)), n, urand_between(1, 6)));
    for (int slot = env.source.current_slot + 1; slot < env.source.current_slot + 200 && ecr_slot < 0; slot++)
      if (env.source.slot_last_crossing(slot) - env.model.latency_now() >= first + ecr_offset) ecr_slot = slot;
    omr_log::check(env.source.schedule_frame(ecr_slot, frame_typed(TI_ECR, 0)), "no slot for the ECR");
    for (int n = first; n < first + crossings; n++) void'(trigger_at(n));
  endtask

  task automatic test_ecr_tags();
    int empty_before;
    int dry = 0;
    bench_start();
    wait_lock();
    env.tag_pressure = 1;
    write_reg(REG_MARKER_PERIOD, 64);
    write_reg(REG_LINK, 0);
    write_reg(REG_LATENCY, 24);
    while (env.link.lane_mode != 0 && env.crossing < 3000) @(posedge bx_clk);
    omr_log::check(env.link.lane_mode == 0, "lane mode one never reached the link");

    flood(72, 2, 48);
    wait_crossings(200);
    empty_before = env.model.empty_events;
    drain(12000);
    omr_log::check(env.model.ecr_count == 1, "ECR not executed");
    omr_log::check(env.model.empty_events > 0, "tags never ran out, so the corner was not reached");
    foreach (env.model.done[i]) begin
      omr_exp_event item = env.model.done[i];
      if (item.empty && !item.coalesced && item.d >= env.model.ecr_only[0] - 8 && item.d <= env.model.ecr_only[0]) dry++;
    end
    omr_log::check(dry > 0, "no event just before the ECR found the tag pool dry");

    write_reg(REG_LINK, 2);
    flood(56, 2, 44);
    drain(12000);
    read_counters();
    drain();
    finish_test(100);
  endtask
