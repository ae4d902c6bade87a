// Injection timing against a crossing-level model, over delays, restarts and resets.
`timescale 1ns / 1ps

module tb_cal_sequencer;

  import omr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 600_000;
  localparam int unsigned CAL_PHASE = 1;  // decoder pulse phase in crossing d+1

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   checks = 0;
  int   errors = 0;

  always #1.5625 clk = ~clk;

  // CROSSINGS
  // phase of the current clock, crossing k starts on the clock after a strobe
  logic [PHASE_W-1:0] phase = '0;
  int                 crossing = 0;
  logic               bx_strobe;

  always @(posedge clk) begin
    phase <= phase + 1'b1;
    if (phase == PHASE_W'(PHASES - 1)) crossing <= crossing + 1;
  end

  assign bx_strobe = rst_n && (phase == PHASE_W'(PHASES - 1));

  // DEVICE UNDER TEST
  logic                  cal;
  logic [           7:0] cal_delay;
  logic [CAL_FINE_W-1:0] cal_fine_delay;
  logic                  cal_inject;
  logic [CAL_FINE_W-1:0] cal_fine_delay_out;

  omr_cal_sequencer dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .bx_strobe_i     (bx_strobe),
      .cal_i           (cal),
      .cal_delay_i     (cal_delay),
      .cal_fine_delay_i(cal_fine_delay),
      .cal_inject_o    (cal_inject),
      .cal_fine_delay_o(cal_fine_delay_out)
  );

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("ERROR in crossing %0d phase %0d: %s", crossing, phase, what);
    end
  endtask

  // MODEL
  // A command decided in crossing d arrives in phase 1 of d+1 and injects in
  // crossing d + 1 + delay, with a delay of zero run as one. A new command
  // replaces one that has not started injecting.
  typedef struct {
    int delay;
    int code;
  } command_t;

  command_t scheduled             [int];  // by arrival crossing
  int       pending_crossing = -1;
  int       pending_code;
  int       active_crossing = -1;
  int       active_code;
  int       injections = 0;
  int       injected_clocks = 0;
  int       commands = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      pending_crossing = -1;
      active_crossing  = -1;
      cal              = 1'b0;
    end else begin
      if (phase == 0 && pending_crossing == crossing) begin
        active_crossing  = crossing;
        active_code      = pending_code;
        pending_crossing = -1;
        injections++;
      end

      check(cal_inject == (active_crossing == crossing), $sformatf(
            "cal_inject_o %0b, expected %0b", cal_inject, active_crossing == crossing));
      if (active_crossing == crossing) begin
        injected_clocks++;
        check(int'(cal_fine_delay_out) == active_code, $sformatf(
              "fine delay %0d during injection, expected %0d", cal_fine_delay_out, active_code));
      end

      cal = 1'b0;
      if (phase == CAL_PHASE && scheduled.exists(crossing)) begin
        command_t command;
        command          = scheduled[crossing];
        cal              = 1'b1;
        cal_delay        = 8'(command.delay);
        cal_fine_delay   = CAL_FINE_W'(command.code);
        pending_crossing = crossing + ((command.delay == 0) ? 1 : command.delay);
        pending_code     = command.code;
        scheduled.delete(crossing);
        commands++;
      end else if ($urandom_range(0, 3) == 0) begin
        // the register may change at any other time without effect on a sequence
        cal_delay      = 8'($urandom);
        cal_fine_delay = CAL_FINE_W'($urandom);
      end
    end
  end

  task automatic wait_crossings(input int count);
    int target;
    target = crossing + count;
    while (crossing < target) @(negedge clk);
  endtask

  task automatic schedule(input int after, input int delay, input int code = -1);
    scheduled[crossing+after] = '{delay, (code < 0) ? int'($urandom_range(0, 31)) : code};
  endtask

  task automatic wait_idle();
    while (scheduled.size() != 0 || pending_crossing >= 0) @(negedge clk);
    wait_crossings(2);
  endtask

  // SEQUENCE
  initial begin
    cal            = 1'b0;
    cal_delay      = '0;
    cal_fine_delay = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    wait_crossings(3);

    // every delay from 0 to 40, then the largest values
    for (int delay = 0; delay <= 40; delay++) begin
      schedule(1, delay);
      wait_idle();
    end
    for (int delay = 250; delay <= 255; delay++) begin
      schedule(1, delay);
      wait_idle();
    end

    // random delays at the decoder spacing of one frame and more
    for (int trial = 0; trial < 150; trial++) begin
      int gap;
      int first;
      first = $urandom_range(0, 24);
      gap   = $urandom_range(4, 30);
      schedule(1, first);
      schedule(1 + gap, $urandom_range(0, 24));
      wait_idle();
    end

    // a restart in the very crossing of an injection and in the crossing before
    for (int delay = 1; delay <= 6; delay++) begin
      schedule(1, 4);
      schedule(1 + 4, delay);
      wait_idle();
      schedule(1, 4);
      schedule(1 + 3, delay);
      wait_idle();
    end

    // back-to-back commands, closer than the decoder sends them
    for (int trial = 0; trial < 100; trial++) begin
      for (int index = 0; index < 5; index++) begin
        schedule(1 + index * $urandom_range(1, 3), $urandom_range(0, 5));
      end
      wait_idle();
    end

    // reset while a sequence is pending cancels it
    for (int trial = 0; trial < 5; trial++) begin
      schedule(1, 10);
      wait_crossings(5);
      check(pending_crossing >= 0, "sequence pending before reset");
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      check(!cal_inject && cal_fine_delay_out == '0, "outputs zero in reset");
      rst_n = 1'b1;
      wait_crossings(20);
      check(injections > 0, "injections seen");
    end

    wait_idle();
    $display(
        "cal_sequencer: %0d checks, %0d commands, %0d injections, %0d injected clocks, %0d errors",
        checks, commands, injections, injected_clocks, errors);
    if (errors == 0 && checks > 10000 && injections > 400 && injected_clocks == 8 * injections) begin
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
