  task automatic write_and_read(int addr, int data);
    env.source.push_write(addr, data);
    env.source.push_read(addr);
    wait_commands();
  endtask

  task automatic traffic_in_mode(int mode);
    write_reg(REG_LINK, mode);
    // the mode changes at the next marker
    wait_crossings(80);
    env.trigger_rate = 1.0 / 8.0;
    random_traffic(12, 0.004);
    drain();
  endtask

  task automatic test_regs();
    int status_start;
    int status_end;
    int period;
    bench_start();
    wait_lock();

    // RESET VALUES
    for (int addr = 0; addr < 256; addr++) begin
      if (!(addr <= 8'h1A || (addr >= 8'h20 && addr <= 8'h37) || addr == 8'h40 || addr == 8'h80 || addr == 8'hFF)) continue;
      if (addr == REG_PIX_CMD) continue;
      env.source.push_read(addr);
      if (addr % 8 == 7) wait_commands();
    end
    wait_commands();
    drain();

    // READ AND WRITE
    write_and_read(REG_LATENCY, 20);
    write_and_read(REG_LATENCY, 5);
    write_and_read(REG_LATENCY, 499);
    write_and_read(REG_LATENCY, 600);
    write_and_read(REG_LATENCY, 250);
    write_and_read(REG_FRONTEND, 16'h0123);
    write_and_read(REG_FRONTEND, 16'h005F);
    write_and_read(REG_EVENT_LIMIT, 16'h0ABC);
    write_and_read(REG_EVENT_LIMIT, 0);
    write_and_read(REG_WATCHDOG, 16'h1234);
    write_and_read(REG_WATCHDOG, 4000);
    write_and_read(REG_MARKER_PERIOD, 10);
    write_and_read(REG_MARKER_PERIOD, 40);
    write_and_read(REG_SERVICE_SLOTS, 5);
    write_and_read(REG_SERVICE_SLOTS, 200);
    write_and_read(REG_CMD_LOCK, 16'h0034);
    write_and_read(REG_CMD_LOCK, 16'h0084);
    write_and_read(REG_CAL, 16'h1F05);
    write_and_read(REG_ADC_INTERVAL, 16'hBEEF);
    write_and_read(REG_ADC_INTERVAL, 0);
    write_and_read(REG_ADC_ENABLE, 16'h00A5);
    write_and_read(REG_ADC_ENABLE, 0);
    for (int i = 0; i < 4; i++) write_and_read(REG_PIX_COLS_0 + i, 16'hA5A5 ^ (i * 16'h1111));
    write_and_read(REG_PIX_ROW, 16'h01FF);
    write_and_read(REG_PIX_MASK, 16'h00C3);
    write_and_read(REG_PIX_DATA, 16'h0ABC);
    write_and_read(REG_PIX_READ_COL, 16'h01AB);
    write_and_read(REG_PIX_FIELDS, 16'h0000);
    write_and_read(REG_PIX_CMD, 16'h0001);
    for (int i = 0; i < 4; i++) write_reg(REG_PIX_COLS_0 + i, 0);

    // READ-ONLY AND UNDEFINED ADDRESSES
    write_and_read(REG_L1ID, 16'h1234);
    write_and_read(REG_STATUS, 16'h0000);
    write_and_read(8'h0C, 16'h5555);
    write_and_read(8'hC0, 16'h5555);
    read_reg(REG_UNDEFINED);

    // CHIP ADDRESSING
    env.source.push_write(REG_WATCHDOG, 16'h5555, 0, (CHIP_ID + 3) % 8);
    env.source.push_read(REG_WATCHDOG);
    env.source.push_write(REG_WATCHDOG, 16'h6666, 0, CHIP_ID);
    env.source.push_read(REG_WATCHDOG, 0, CHIP_ID);
    env.source.push_read(REG_WATCHDOG, 0, (CHIP_ID + 1) % 8);
    wait_commands();

    // FRAMES BETWEEN THE FRAMES OF A WRITE
    env.source.push(frame_typed(TI_WRREG, chip_field(1, 0)));
    env.source.push(frame_data(REG_WATCHDOG));
    env.source.push(FRAME_IDLE);
    env.source.push(FRAME_SYNC);
    env.source.push(frame_typed(TI_BCR, 3));
    env.source.push(frame_data(8'h07));
    env.source.push(frame_typed(TI_ECR, 9));
    env.source.push(frame_data(8'hD0));
    env.source.push_read(REG_WATCHDOG);
    wait_commands();

    // PROTOCOL ERRORS
    env.source.push(frame_data(8'h12));
    env.source.push(frame_typed(TI_WRREG, chip_field(1, 0)));
    env.source.push(frame_data(REG_WATCHDOG));
    env.source.push_write(REG_EVENT_LIMIT, 0);
    env.source.push(frame_typed(TI_RDREG, chip_field(1, 0)));
    env.source.push_read(REG_WATCHDOG);
    wait_commands();
    read_counters();
    drain();

    // LANE MODES UNDER TRAFFIC
    write_reg(REG_MARKER_PERIOD, 32);
    write_reg(REG_LATENCY, 40);
    traffic_in_mode(1);
    traffic_in_mode(0);
    traffic_in_mode(2);

    // STATUS BLOCKS
    period = 70;
    write_reg(REG_STATUS_PERIOD, period);
    status_start = env.status_seen;
    wait_crossings(12 * period);
    write_reg(REG_STATUS_PERIOD, 0);
    wait_crossings(2 * period);
    status_end = env.status_seen;
    omr_log::check(status_end - status_start >= 11 && status_end - status_start <= 14,
                   $sformatf("%0d status blocks in %0d periods", status_end - status_start, 12));
    omr_log::check(env.markers_seen >= 8, $sformatf("only %0d markers seen", env.markers_seen));
    read_counters();
    drain();
    finish_test(30);
  endtask
