module tb_top_main #(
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

  initial begin
    int triggers;
    real density;
    if (!$value$plusargs("triggers=%d", triggers)) triggers = 300;
    if (!$value$plusargs("density=%f", density)) density = 0.00094;
    bench_start();
    wait_lock();
    write_reg(REG_STATUS_PERIOD, 700);
    random_traffic(triggers, density);
    drain();
    read_counters();
    drain();
    finish_test(triggers / 2);
  end
endmodule
