module tb_top_reset #(
    parameter int unsigned CORE_ROWS = 8,
    parameter int unsigned CORE_COLS = 8,
    parameter int unsigned BUFFER_DEPTH = 8,
    parameter int unsigned NUM_TAGS = 32,
    parameter int unsigned MAX_LATENCY = 500
);
  import omr_pkg::*;
  import omr_symbols_pkg::*;
  import omr_tb_pkg::*;

`include "omr_tb_harness.svh"

  // Pulses that span the reset are seen as leading edges in crossing 0.
  task automatic reset_under_traffic(int hold_clocks);
    for (int i = 0; i < 12; i++) void'(hit_at(int'(urand(PIXEL_ROWS)), int'(urand(PIXEL_COLS)), env.crossing + 2, urand_between(30, 60)));
    wait_crossings(5);
    env.preamble = 4;
    chip_reset(hold_clocks, 0.7);
    // Commands follow the four syncs at once: a read, a trigger and a write.
    env.source.push_read(REG_LATENCY);
    env.source.push(frame_trigger(15, 7));
    env.source.push_write(REG_LATENCY, 60);
    env.source.push_read(REG_L1ID);
    // crossings 0 to 3, where the pulses held through the reset start
    for (int n = 0; n < 4; n++) omr_log::check(env.source.schedule_trigger(n, 60), "no slot for a trigger after reset");
    wait_commands();
    omr_log::check(env.model.latency_now() == 60, "latency write after reset not executed by the model");
    env.trigger_from = env.crossing;
  endtask

  initial begin
    bench_start();
    wait_lock();
    write_reg(REG_LATENCY, 100);
    env.sensor.density = 0.002;
    env.sensor.random_on = 1;
    env.trigger_rate = 1.0 / 15.0;
    env.trigger_from = env.crossing;
    env.random_triggers = 1;
    wait_crossings(700);
    reset_under_traffic(24);
    wait_crossings(400);
    reset_under_traffic(3);
    wait_crossings(400);
    env.random_triggers = 0;
    wait_crossings(120);
    env.sensor.random_on = 0;
    read_counters();
    drain();
    finish_test(40);
  end
endmodule
