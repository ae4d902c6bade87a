// ADC sequencer with a converter model of variable conversion time and a temperature sensor.
`timescale 1ns / 1ps

module tb_adc_sequencer;

  import omr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned TEMPERATURE_CHANNEL = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int checks = 0;
  int errors = 0;

  always #1.5625 clk = ~clk;

  // CROSSINGS
  logic [PHASE_W-1:0] phase = '0;
  logic               bx_strobe;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    phase <= phase + 1'b1;
  end

  assign bx_strobe = (phase == PHASE_W'(PHASES - 1));

  // DEVICE UNDER TEST
  logic [ADC_CHANNELS-1:0]            adc_enable;
  logic [            15:0]            adc_interval;
  logic [             2:0]            adc_select;
  logic                               adc_start;
  logic                               adc_valid;
  logic [       ADC_W-1:0]            adc_data;
  logic [ADC_CHANNELS-1:0][ADC_W-1:0] adc_result;

  omr_adc_sequencer dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .bx_strobe_i   (bx_strobe),
      .adc_enable_i  (adc_enable),
      .adc_interval_i(adc_interval),
      .adc_select_o  (adc_select),
      .adc_start_o   (adc_start),
      .adc_valid_i   (adc_valid),
      .adc_data_i    (adc_data),
      .adc_result_o  (adc_result)
  );

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("ERROR at cycle %0d: %s", cycle, what);
    end
  endtask

  // CONVERTER AND SENSOR MODELS
  // Channel 7 reads a temperature sensor, the others a slowly drifting voltage.
  int unsigned             conversion_min = 2;
  int unsigned             conversion_max = 12;
  real                     temperature = 25.0;
  bit                      adc_busy = 1'b0;
  int unsigned             adc_remaining;
  logic        [      2:0] adc_channel;
  logic        [ADC_W-1:0] voltage             [ADC_CHANNELS];
  int                      conversions         [ADC_CHANNELS];

  function automatic logic [ADC_W-1:0] sensor_code(input real celsius);
    real code;
    code = 1800.0 - 6.5 * celsius;  // falling diode voltage
    if (code < 0.0) code = 0.0;
    if (code > 4095.0) code = 4095.0;
    return ADC_W'($rtoi(code));
  endfunction

  always @(negedge clk) begin
    adc_valid = 1'b0;
    adc_data  = ADC_W'($urandom);
    temperature += ($urandom_range(0, 200) - 100) * 0.001;
    foreach (voltage[channel]) begin
      if ($urandom_range(0, 63) == 0) voltage[channel] = ADC_W'($urandom);
    end
    if (adc_busy) begin
      if (adc_remaining == 0) begin
        adc_valid = 1'b1;
        adc_data = (adc_channel == 3'(TEMPERATURE_CHANNEL)) ? sensor_code(temperature) :
            voltage[adc_channel];
        adc_busy = 1'b0;
      end else begin
        adc_remaining--;
      end
    end
  end

  always @(posedge clk) begin
    if (adc_start) begin
      check(!adc_busy, "start while the converter is busy");
      adc_busy      = 1'b1;
      adc_channel   = adc_select;
      adc_remaining = $urandom_range(conversion_min, conversion_max);
    end
  end

  // MODEL
  // A conversion falls due at the end of every adc_interval-th crossing,
  // counted from reset or from a zero interval. It starts on the next clock
  // if the converter has returned its previous result, otherwise on the clock
  // after that result. Due conversions merge while one waits, and with no
  // channel enabled they are dropped. Channels go in ascending order, wrapping,
  // from the lowest enabled one after reset.
  int               crossings_counted = 0;
  bit               due = 1'b0;
  bit               outstanding = 1'b0;
  bit               expect_start = 1'b0;
  int               last_channel = -1;
  int               expected_channel = 0;
  logic [ADC_W-1:0] expected_result       [ADC_CHANNELS];
  int               starts = 0;
  int               last_start_cycle = -1;
  int               even_spacing = 0;
  bit               spacing_check = 1'b0;

  function automatic int next_enabled(input int from);
    for (int step = 1; step <= ADC_CHANNELS; step++) begin
      int channel;
      channel = (from + step) % ADC_CHANNELS;
      if (adc_enable[channel]) return channel;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      crossings_counted = 0;
      due               = 1'b0;
      outstanding       = 1'b0;
      expect_start      = 1'b0;
      last_channel      = -1;
      foreach (expected_result[channel]) expected_result[channel] = '0;
    end else begin
      bit tick;
      bit start_now;

      // the result returned in this clock is stored at this edge
      if (adc_valid && outstanding) begin
        expected_result[expected_channel] = adc_data;
        outstanding = 1'b0;
      end

      start_now = due && !outstanding && !expect_start && adc_enable != '0;
      tick = 1'b0;
      if (adc_interval == 0) begin
        crossings_counted = 0;
      end else if (bx_strobe) begin
        crossings_counted++;
        if (crossings_counted >= adc_interval) begin
          tick = 1'b1;
          crossings_counted = 0;
        end
      end
      due = ((due && !start_now) || tick) && adc_interval != 0 && adc_enable != '0;

      expect_start = start_now;
      if (start_now) begin
        expected_channel = next_enabled((last_channel < 0) ? ADC_CHANNELS - 1 : last_channel);
        last_channel     = expected_channel;
        outstanding      = 1'b1;
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      check(adc_start == expect_start, $sformatf(
            "adc_start_o %0b, expected %0b", adc_start, expect_start));
      if (adc_start && expect_start) begin
        starts++;
        conversions[expected_channel]++;
        check(int'(adc_select) == expected_channel, $sformatf(
              "channel %0d selected, expected %0d", adc_select, expected_channel));
        if (spacing_check && last_start_cycle >= 0) begin
          check(cycle - last_start_cycle == PHASES * adc_interval, $sformatf(
                "starts %0d clocks apart at interval %0d", cycle - last_start_cycle, adc_interval));
          even_spacing++;
        end
        last_start_cycle = cycle;
      end
      if (outstanding) begin
        check(int'(adc_select) == expected_channel, "select held during the conversion");
      end
      foreach (expected_result[channel]) begin
        check(adc_result[channel] == expected_result[channel], $sformatf(
              "ADC_RESULT_%0d is %0d, expected %0d",
              channel,
              adc_result[channel],
              expected_result[channel]
              ));
      end
    end else begin
      check(adc_start == 1'b0 && adc_select == '0 && adc_result == '0, "outputs zero in reset");
    end
  end

  task automatic run(input int unsigned clocks);
    repeat (clocks) @(negedge clk);
  endtask

  task automatic set_config(input logic [ADC_CHANNELS-1:0] enable, input int interval);
    @(negedge clk);
    adc_enable       = enable;
    adc_interval     = 16'(interval);
    last_start_cycle = -1;
  endtask

  // SEQUENCE
  initial begin
    adc_enable   = '0;
    adc_interval = '0;
    foreach (voltage[channel]) voltage[channel] = ADC_W'($urandom);
    run(5);
    rst_n = 1'b1;

    // stopped at reset values
    run(200);
    check(starts == 0, "no conversion with a zero interval");

    // every channel, conversions shorter than a crossing, exact spacing
    conversion_min = 1;
    conversion_max = 5;
    spacing_check  = 1'b1;
    set_config('1, 3);
    run(3000);
    set_config(8'b1000_0001, 1);
    run(1000);
    set_config(8'b1000_0000, 5);
    run(1000);
    spacing_check    = 1'b0;
    last_start_cycle = -1;

    // conversions longer than the interval make the starts wait
    conversion_min = 10;
    conversion_max = 60;
    set_config(8'b1010_0110, 1);
    run(4000);
    set_config('1, 2);
    run(4000);

    // random masks and intervals, changed at any time
    for (int trial = 0; trial < 60; trial++) begin
      conversion_min = $urandom_range(1, 10);
      conversion_max = conversion_min + $urandom_range(0, 40);
      set_config(($urandom_range(0, 4) == 0) ? '0 : ADC_CHANNELS'($urandom), ($urandom_range(0, 5
                 ) == 0) ? 0 : $urandom_range(1, 12));
      run($urandom_range(50, 1500));
    end

    // stop and restart
    set_config(8'b0111_1111, 0);
    run(500);
    set_config(8'b1111_0000, 4);
    run(2000);

    // reset in mid-conversion, with the converter finishing afterwards
    conversion_min = 20;
    conversion_max = 30;
    set_config('1, 1);
    run(300);
    while (!adc_busy) @(negedge clk);
    @(posedge clk);
    #0.5;
    rst_n = 1'b0;
    run(3);
    rst_n = 1'b1;
    set_config('0, 0);
    run(100);
    set_config(8'b1000_0000, 2);
    conversion_min = 2;
    conversion_max = 8;
    run(2000);

    $display("adc_sequencer: %0d checks, %0d starts, %0d evenly spaced, per channel %p, %0d errors",
             checks, starts, even_spacing, conversions, errors);
    if (errors == 0 && checks > 10000 && starts > 500 && even_spacing > 100 &&
        conversions[TEMPERATURE_CHANNEL] > 50) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: simulation did not finish");
  end

endmodule
