  // A trigger in every crossing on one lane fills the block FIFO and then the
  // event-order FIFO. ECR and BCR frames take the few slots left free.
  task automatic test_dr8();
    int first;
    int slot;
    int marks[$] = '{230, 231, 280, 330, 331, 332, 400};
    int kinds[$] = '{TI_ECR, TI_BCR, TI_BCR, TI_ECR, TI_ECR, TI_BCR, TI_ECR};
    bench_start();
    wait_lock();
    env.tag_pressure = 1;
    write_reg(REG_MARKER_PERIOD, 64);
    write_reg(REG_LINK, 0);
    write_reg(REG_LATENCY, 40);
    while (env.link.lane_mode != 0 && env.crossing < 3000) @(posedge bx_clk);
    omr_log::check(env.link.lane_mode == 0, "lane mode one never reached the link");

    first = env.crossing + 30;
    foreach (marks[i]) begin
      slot = floor_div(first + marks[i] + 40, 4) + i;
      while (!env.source.schedule_frame(slot, frame_typed(kinds[i], i))) slot++;
    end
    for (int n = first; n < first + 480; n++) void'(trigger_at(n));
    env.sensor.density = 0.0003;
    env.sensor.random_on = 1;
    wait_crossings(first + 500 - env.crossing);
    env.sensor.random_on = 0;
    drain(20000);
    omr_log::check(env.model.coalesced_events > 0, "no coalesced events, so the event-order FIFO never filled");
    omr_log::check(env.model.ecr_count == 4 && env.model.bcr_count == 3, "ECR or BCR frames not executed");
    read_counters();
    drain();
    finish_test(300);
  endtask
