module tb_top_dr5 #(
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

  // At the shortest latency the long code of a low region is written just
  // before the token reaches the core, and a short hit waits behind it.
  task automatic core_pair(int core_row, int core_col, int n);
    int low_region = int'(urand(4));
    int high_region = urand_between(low_region + 4, 15);
    int low_pixel = int'(urand(4));
    int high_pixel = int'(urand(4));
    int long_tot = (urand(3) == 0) ? urand_between(16, 40) : urand_between(12, 15);
    void'(hit_at(record_row(core_row, low_region, low_pixel), record_col(core_col, low_region, low_pixel), n, long_tot));
    void'(hit_at(record_row(core_row, high_region, high_pixel), record_col(core_col, high_region, high_pixel), n, urand_between(1, 3)));
  endtask

  task automatic run(int frontend, int count);
    int n;
    write_reg(REG_FRONTEND, frontend);
    n = env.crossing + 40;
    for (int i = 0; i < count; i++) begin
      int cores = urand_between(1, 6);
      for (int j = 0; j < cores; j++) core_pair(int'(urand(CORE_ROWS)), int'(urand(CORE_COLS)), n);
      void'(trigger_at(n));
      n += urand_between(1, 6);
    end
    wait_crossings(n - env.crossing + 60);
    drain();
  endtask

  initial begin
    bench_start();
    wait_lock();
    write_reg(REG_LATENCY, MIN_LATENCY);
    run(16'h005F, 120);
    run(16'h004F, 60);
    run(16'h0050, 60);
    run(16'h0048, 40);
    read_counters();
    drain();
    finish_test(250);
  end
endmodule
