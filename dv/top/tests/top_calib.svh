  task automatic pixel_write(int row, int columns, int mask, int data, int fields);
    env.source.push_write(REG_PIX_COLS_0, columns);
    env.source.push_write(REG_PIX_ROW, row);
    env.source.push_write(REG_PIX_MASK, mask);
    env.source.push_write(REG_PIX_DATA, data);
    env.source.push_write(REG_PIX_FIELDS, fields);
    env.source.push_write(REG_PIX_CMD, 1);
    wait_commands();
    wait_crossings(12);
  endtask

  task automatic pixel_read(int row, int col);
    env.source.push_write(REG_PIX_ROW, row);
    env.source.push_write(REG_PIX_READ_COL, col);
    env.source.push_write(REG_PIX_CMD, 2);
    env.source.push(FRAME_IDLE);
    env.source.push(FRAME_IDLE);
    env.source.push(FRAME_IDLE);
    env.source.push_read(REG_PIX_READ_DATA);
    wait_commands();
  endtask

  // Inject, then trigger the crossing in which the front end fires.
  task automatic inject_and_trigger(bit selected);
    int scheduled = env.model.cal_expect.num();
    env.source.push(frame_typed(TI_CAL, chip_field(0, selected ? CHIP_ID : (CHIP_ID + 2) % 8)));
    wait_commands();
    if (!selected) begin
      omr_log::check(env.model.cal_expect.num() == scheduled, "calibration for another chip was scheduled");
      return;
    end
    wait_crossings(60);
  endtask

  task automatic test_calib();
    int adc_count;
    bench_start();
    wait_lock();
    write_reg(REG_LATENCY, 30);

    // PIXEL CONFIGURATION
    pixel_write(13 % PIXEL_ROWS, 16'b0100_1010, 8'b1001_0110, 12'hF31, 12'hFFF);
    check_pixel_analog();
    pixel_write(13 % PIXEL_ROWS, 16'b0000_0010, 8'b1111_1111, 12'h01E, 12'h01F);
    check_pixel_analog();
    pixel_write(40 % PIXEL_ROWS, 16'b1111_1111, 8'b0000_0001, 12'hE00, 12'hC00);
    pixel_write(41 % PIXEL_ROWS, 16'b1000_0001, 8'b1010_1010, 12'h4AA, 12'hFFF);
    pixel_write(20 % PIXEL_ROWS, 16'b1111_1111, 8'b1111_1111, 12'h000, 12'h200);
    pixel_write(600, 16'b1111_1111, 8'b1111_1111, 12'hFFF, 12'hFFF);
    check_pixel_analog();
    pixel_read(13 % PIXEL_ROWS, 25 % PIXEL_COLS);
    pixel_read(13 % PIXEL_ROWS, 24 % PIXEL_COLS);
    pixel_read(40 % PIXEL_ROWS, 56 % PIXEL_COLS);
    pixel_read(20 % PIXEL_ROWS, 3);
    pixel_read(0, 0);

    // INJECTION AND HIT-OR
    env.trigger_injections = 1;
    write_reg(REG_CAL, 16'h090C);
    inject_and_trigger(1);
    inject_and_trigger(0);
    write_reg(REG_CAL, 16'h1300);
    env.injection_tot = 3;
    inject_and_trigger(1);
    env.injection_tot = 11;
    inject_and_trigger(1);
    random_traffic(25, 0.004);
    drain();
    omr_log::check(env.cal_checks >= 3, $sformatf("cal_inject_o seen in %0d crossings", env.cal_checks));
    omr_log::check(env.hit_or_checks > 500, $sformatf("hit_or_o checked in %0d crossings", env.hit_or_checks));

    // ADC SEQUENCER
    write_reg(REG_ADC_ENABLE, 8'hA5);
    write_reg(REG_ADC_INTERVAL, 15);
    wait_crossings(600);
    for (int ch = 0; ch < ADC_CHANNELS; ch++) env.source.push_read(REG_ADC_RESULT_0 + ch);
    wait_commands();
    write_reg(REG_ADC_INTERVAL, 2);
    wait_crossings(300);
    write_reg(REG_ADC_ENABLE, 8'h80);
    wait_crossings(100);
    write_reg(REG_ADC_INTERVAL, 0);
    wait_crossings(20);
    adc_count = env.adc_starts;
    wait_crossings(300);
    omr_log::check(env.adc_starts == adc_count, "adc: conversions after the interval was cleared");
    for (int ch = 0; ch < ADC_CHANNELS; ch++) env.source.push_read(REG_ADC_RESULT_0 + ch);
    wait_commands();
    omr_log::check(env.adc_starts > 60, $sformatf("adc: only %0d conversions", env.adc_starts));
    read_counters();
    drain();
    finish_test(20);
  endtask
