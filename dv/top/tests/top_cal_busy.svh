  // Calibration commands arrive while random hits and triggers keep the
  // readout busy, and every injection is triggered in the crossing its pulses
  // lead in. A command decided in crossing d reaches the sequencer in phase 1
  // of d+1, so a second command four crossings later meets an injection
  // delayed by four crossings under way and one delayed by five still pending.
  bit cal_busy_watch;
  int cal_busy_keys[int];  // injections the model held at the previous clock, with their codes
  int cal_busy_code;  // fine-delay code of the latest command
  int cal_busy_from;  // first crossing in which the output must show it
  int cal_busy_injections;
  string cal_busy_seen;  // crossings with an injection
  int cal_busy_code_checks;
  bit cal_busy_inject_previous;

  // Outside an injection crossing the fine-delay code is that of the latest
  // command, from the crossing after the one in which the command arrives.
  always @(posedge clk) begin
    if (cal_busy_watch && rst_n && !awaiting_crossing) begin
      foreach (env.model.cal_expect[x])
        if (!cal_busy_keys.exists(x) || cal_busy_keys[x] != env.model.cal_expect[x]) begin
          cal_busy_code = env.model.cal_expect[x];
          cal_busy_from = env.crossing + 2;
        end
      cal_busy_keys = env.model.cal_expect;
      if (cal_busy_code >= 0 && env.crossing >= cal_busy_from && !env.model.cal_expect.exists(env.crossing)) begin
        cal_busy_code_checks++;
        omr_log::check(int'(cal_fine_delay) == cal_busy_code, $sformatf("cal busy: cal_fine_delay_o is %0d in crossing %0d phase %0d, the latest command took %0d",
                                                                        cal_fine_delay, env.crossing, phase, cal_busy_code));
      end
      if (cal_inject && !cal_busy_inject_previous) begin
        cal_busy_injections++;
        cal_busy_seen = $sformatf("%s %0d", cal_busy_seen, env.crossing);
      end
      cal_busy_inject_previous = cal_inject;
    end
  end

  function automatic bit [15:0] cal_busy_frame(bit broadcast, int chip);
    return frame_typed(TI_CAL, chip_field(broadcast, chip));
  endfunction

  task automatic cal_busy_command(bit broadcast, int chip);
    env.source.push(cal_busy_frame(broadcast, chip));
    wait_commands();
  endtask

  // The frames go into consecutive command slots, ahead of the random
  // triggers, so their decisions lie exactly four crossings apart.
  task automatic cal_busy_frames(bit [15:0] frames[$]);
    int slot = env.source.current_slot + 2;
    bit free;
    do begin
      free = 1;
      foreach (frames[i]) if (env.source.slot_busy(slot + i)) free = 0;
      if (!free) slot++;
    end while (!free);
    foreach (frames[i]) omr_log::check(env.source.schedule_frame(slot + i, frames[i]), $sformatf("cal busy: command slot %0d taken", slot + i));
    while (env.source.current_slot <= slot + frames.size()) @(posedge bx_clk);
    wait_crossings(4);
  endtask

  // Waits until the latest injection has been triggered and read out.
  task automatic cal_busy_settle();
    int last = 0;
    foreach (env.model.cal_expect[x]) last = max_int(last, x);
    wait_until_crossing(last + env.model.latency_now() + 20);
  endtask

  task automatic test_cal_busy();
    int other_chip = (CHIP_ID + 3) % 8;
    int expected_injections = 0;
    bit [15:0] pair[$];
    bit [15:0] rewrite[$];
    bench_start();
    wait_lock();
    write_reg(REG_LATENCY, 40);
    cal_busy_code = -1;

    // injection and hit-OR on a few pixels of every core column
    pixel_write(5 % PIXEL_ROWS, 16'hFFFF, 8'b1000_0001, 12'hC00, 12'hC00);
    pixel_write(42 % PIXEL_ROWS, 16'b1010_0101, 8'b0010_0000, 12'hC00, 12'hC00);
    pixel_write(63 % PIXEL_ROWS, 16'b1000_0001, 8'b0100_0100, 12'h400, 12'h400);
    check_pixel_analog();

    env.trigger_injections = 1;
    env.sensor.density = 0.00094;
    env.sensor.random_on = 1;
    env.trigger_rate = 1.0 / 8.0;
    env.trigger_from = env.crossing;
    env.random_triggers = 1;
    cal_busy_watch = 1;
    wait_crossings(60);

    // A delay of zero acts as one, with the largest fine-delay code.
    write_reg(REG_CAL, 16'h1F00);
    env.injection_tot = 4;
    cal_busy_command(0, CHIP_ID);
    expected_injections += 1;
    cal_busy_settle();

    // The longest delay. A CAL write and a command for another chip meet the
    // pending injection, which keeps the delay and code of its own command.
    write_reg(REG_CAL, 16'h07FF);
    env.injection_tot = 15;
    cal_busy_command(0, CHIP_ID);
    wait_crossings(20);
    write_reg(REG_CAL, 16'h0A03);
    env.source.push_read(REG_CAL);
    cal_busy_command(0, other_chip);
    expected_injections += 1;
    cal_busy_settle();

    // A second command restarts the sequence with the values of its own time.
    write_reg(REG_CAL, 16'h0596);
    env.injection_tot = 1;
    cal_busy_command(1, CHIP_ID);
    wait_crossings(6);
    write_reg(REG_CAL, 16'h0914);
    cal_busy_command(0, CHIP_ID);
    expected_injections += 1;
    cal_busy_settle();

    // A second command in the injection crossing leaves the injection whole.
    pair = '{cal_busy_frame(0, CHIP_ID), cal_busy_frame(0, CHIP_ID)};
    write_reg(REG_CAL, 16'h0C04);
    env.injection_tot = 6;
    cal_busy_frames(pair);
    expected_injections += 2;
    cal_busy_settle();

    // One crossing earlier the injection is still pending and is not made.
    write_reg(REG_CAL, 16'h0D05);
    env.injection_tot = 9;
    cal_busy_frames(pair);
    expected_injections += 1;
    cal_busy_settle();

    // A new fine-delay code arrives in the injection crossing. The code must
    // not change before the crossing ends.
    write_reg(REG_CAL, 16'h0E18);
    env.injection_tot = 2;
    rewrite = '{cal_busy_frame(0, CHIP_ID), frame_typed(TI_WRREG, chip_field(1, 0)), frame_data(8'(REG_CAL)), frame_data(8'h11), frame_data(8'h03),
                FRAME_IDLE, cal_busy_frame(0, CHIP_ID)};
    cal_busy_frames(rewrite);
    expected_injections += 2;
    cal_busy_settle();

    // broadcast command with another chip's address, fine-delay code zero
    write_reg(REG_CAL, 16'h0002);
    env.injection_tot = 12;
    cal_busy_command(1, other_chip);
    expected_injections += 1;
    cal_busy_settle();

    env.random_triggers = 0;
    wait_crossings(60);
    env.sensor.random_on = 0;
    drain();
    cal_busy_watch = 0;
    omr_log::note($sformatf("cal busy: injections in crossings%s, fine-delay code checked on %0d clocks outside them", cal_busy_seen, cal_busy_code_checks));
    omr_log::check(cal_busy_injections == expected_injections,
                   $sformatf("cal busy: %0d injections seen, the commands make %0d", cal_busy_injections, expected_injections));
    omr_log::check(env.cal_checks >= expected_injections, $sformatf("cal busy: cal_inject_o expected in %0d crossings", env.cal_checks));
    omr_log::check(cal_busy_code_checks > 1000, $sformatf("cal busy: fine-delay code checked on %0d clocks", cal_busy_code_checks));
    omr_log::check(env.hit_or_checks > 500, $sformatf("cal busy: hit_or_o checked in %0d crossings", env.hit_or_checks));
    read_counters();
    drain();
    finish_test(100);
  endtask
