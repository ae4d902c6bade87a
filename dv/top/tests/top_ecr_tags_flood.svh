  // Random hits in every crossing of the storm, about four held entries per
  // region, with a trigger in every crossing and an ECR inside it.
  task automatic hit_flood(int first, int crossings, int hits_per_crossing, int ecr_offset);
    int ecr_slot = -1;
    for (int n = first; n < first + crossings; n++)
      for (int i = 0; i < hits_per_crossing; i++) void'(hit_at(int'(urand(PIXEL_ROWS)), int'(urand(PIXEL_COLS)), n, urand_between(1, 6)));
    for (int slot = env.source.current_slot + 1; slot < env.source.current_slot + 200 && ecr_slot < 0; slot++)
      if (env.source.slot_last_crossing(slot) - env.model.latency_now() >= first + ecr_offset) ecr_slot = slot;
    omr_log::check(env.source.schedule_frame(ecr_slot, frame_typed(TI_ECR, 0)), "no slot for the ECR");
    for (int n = first; n < first + crossings; n++) void'(trigger_at(n));
  endtask

  // The large events of the storm keep every tag busy on one lane, so the ECR
  // falls while all of them are in flight and some regions are full.
  task automatic test_ecr_tags_flood();
    int dry = 0;
    bench_start();
    wait_lock();
    env.buffer_pressure = 1;
    env.tag_pressure = 1;
    write_reg(REG_MARKER_PERIOD, 64);
    write_reg(REG_LINK, 0);
    write_reg(REG_LATENCY, 24);
    while (env.link.lane_mode != 0 && env.crossing < 3000) @(posedge bx_clk);
    omr_log::check(env.link.lane_mode == 0, "lane mode one never reached the link");

    hit_flood(env.crossing + 30, 72, 60, 48);
    wait_crossings(200);
    drain(12000);
    omr_log::check(env.model.ecr_count == 1, "ECR not executed");
    omr_log::check(env.model.empty_events > 0, "tags never ran out, so the corner was not reached");
    foreach (env.model.done[i]) begin
      omr_exp_event item = env.model.done[i];
      if (item.empty && !item.coalesced && item.d >= env.model.ecr_only[0] - 8 && item.d <= env.model.ecr_only[0]) dry++;
    end
    omr_log::check(dry > 0, "no event just before the ECR found the tag pool dry");

    // four lanes
    write_reg(REG_LINK, 2);
    hit_flood(env.crossing + 30, 60, 40, 20);
    drain(12000);
    read_counters();
    drain();
    finish_test(100);
  endtask
