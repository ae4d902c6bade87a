  localparam int DR8_STORM = 250;

  // One event with a hit on every pixel fills the block FIFO of a single
  // lane and holds the builder for about 300 crossings. A trigger in every
  // crossing behind it takes the other tags, then fills the event-order FIFO
  // and coalesces. ECR and BCR frames take the few slots left free. The storm
  // ends well before the large event can close, so no tag or descriptor is
  // freed while a decision is made.
  task automatic dr8_round(int marks[$], int kinds[$], int first_mark);
    int first = env.crossing + 30;
    int slot;
    hit_every_pixel(first, 2);
    void'(trigger_at(first));
    foreach (marks[i]) begin
      slot = floor_div(first + marks[i] + 40, 4) + i;
      while (!env.source.schedule_frame(slot, frame_typed(kinds[i], first_mark + i))) slot++;
    end
    for (int n = first + 1; n <= first + DR8_STORM; n++) void'(trigger_at(n));
    env.sensor.density = 0.0003;
    env.sensor.random_on = 1;
    // The last trigger frame goes out a latency after its crossing, and only
    // then may four lanes drain the backlog.
    wait_crossings(first + DR8_STORM + 50 - env.crossing);
    env.sensor.random_on = 0;
    write_reg(REG_LINK, 2);
    drain(20000);
  endtask

  task automatic test_dr8();
    int marks[$] = '{80, 81, 120, 160, 161, 162, 220};
    int kinds[$] = '{TI_ECR, TI_BCR, TI_BCR, TI_ECR, TI_ECR, TI_BCR, TI_ECR};
    bench_start();
    wait_lock();
    env.tag_pressure = 1;
    write_reg(REG_MARKER_PERIOD, 64);
    write_reg(REG_LATENCY, 40);
    for (int round = 0; round < 2; round++) begin
      int start;
      write_reg(REG_LINK, 0);
      start = env.crossing;
      while (env.link.lane_mode != 0 && env.crossing < start + 3000) @(posedge bx_clk);
      omr_log::check(env.link.lane_mode == 0, "lane mode one never reached the link");
      dr8_round(marks, kinds, 7 * round);
      foreach (marks[i]) marks[i] += 10;
    end
    omr_log::check(env.model.coalesced_events > 0, "no coalesced events, so the event-order FIFO never filled");
    omr_log::check(env.model.ecr_count == 8 && env.model.bcr_count == 6, "ECR or BCR frames not executed");
    read_counters();
    drain();
    finish_test(300);
  endtask
