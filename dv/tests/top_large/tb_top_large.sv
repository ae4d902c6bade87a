module tb_top_large #(
    parameter int unsigned CORE_ROWS = 24,
    parameter int unsigned CORE_COLS = 28,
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
    int n;
    if (!$value$plusargs("triggers=%d", triggers)) triggers = 30;
    bench_start();
    wait_lock();
    write_reg(REG_LATENCY, 60);
    // corners of the matrix
    n = env.crossing + 30;
    void'(hit_at(0, 0, n, 5));
    void'(hit_at(PIXEL_ROWS - 1, PIXEL_COLS - 1, n, 6));
    void'(hit_at(0, PIXEL_COLS - 1, n, 7));
    void'(hit_at(PIXEL_ROWS - 1, 0, n, 8));
    void'(trigger_at(n));
    wait_crossings(10);
    random_traffic(triggers, 0.00094);
    drain();
    read_counters();
    drain();
    finish_test(triggers / 2);
  end
endmodule
