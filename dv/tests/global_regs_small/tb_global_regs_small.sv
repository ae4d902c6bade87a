// Register file at the smallest matrix and a reduced latency limit.
module tb_global_regs_small;

  tb_global_regs #(
      .CORE_COLS  (8),
      .MAX_LATENCY(100)
  ) u_tb ();

endmodule
