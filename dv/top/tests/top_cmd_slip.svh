  // Slip one bit inside the next trigger frame, then resynchronize with syncs.
  task automatic slip_in_trigger(int bit_in_frame, int direction);
    int slot = -1;
    int keys[$];
    int lost_before = env.decoder.trig_lost;
    int relock_start;
    foreach (env.source.slot_frame[s]) if (slot < 0 && s > env.source.current_slot + 6 && env.source.slot_is_trigger[s]) slot = s;
    if (slot < 0) begin
      omr_log::error("no trigger frame to slip in");
      return;
    end
    env.random_triggers = 0;
    foreach (env.source.slot_frame[s]) if (s > slot) keys.push_back(s);
    foreach (keys[i]) begin
      env.source.slot_frame.delete(keys[i]);
      env.source.slot_is_trigger.delete(keys[i]);
    end
    env.source.slip(16 * slot + bit_in_frame, direction);
    while (env.source.current_slot <= slot + 12) @(posedge bx_clk);
    omr_log::check(!env.decoder.locked, $sformatf("slip at bit %0d: command model still locked", bit_in_frame));
    repeat (8) env.source.push(FRAME_SYNC);
    relock_start = env.crossing;
    while (!env.decoder.locked && env.crossing < relock_start + 200) @(posedge bx_clk);
    omr_log::check(env.decoder.locked, $sformatf("slip at bit %0d: no relock", bit_in_frame));
    wait_commands();
    omr_log::note($sformatf("slip at bit %0d direction %0d: %0d triggers lost", bit_in_frame, direction, env.decoder.trig_lost - lost_before));
    read_reg(REG_STATUS);
    read_reg(REG_TRIG_LOST);
    env.trigger_from = env.crossing;
    env.random_triggers = 1;
    wait_crossings(150);
  endtask

  task automatic test_cmd_slip();
    bench_start();
    wait_lock();
    env.command_slack = 2;
    write_reg(REG_LATENCY, 100);
    env.sensor.density = 0.00094;
    env.sensor.random_on = 1;
    env.trigger_rate = 1.0 / 6.0;
    env.trigger_from = env.crossing;
    env.random_triggers = 1;
    wait_crossings(300);
    slip_in_trigger(11, 1);
    slip_in_trigger(9, -1);
    slip_in_trigger(3, 1);
    slip_in_trigger(15, -1);
    slip_in_trigger(8, 1);
    env.random_triggers = 0;
    wait_crossings(140);
    env.sensor.random_on = 0;
    omr_log::check(env.decoder.trig_lost >= 3, $sformatf("only %0d triggers lost to the slips", env.decoder.trig_lost));
    read_counters();
    drain();
    finish_test(60);
  endtask
