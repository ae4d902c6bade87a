// Formatter under full load with a wide service share and no status blocks.
module tb_formatter_share;
  fmt_bench #(
      .EVENTS       (2000),
      .LOAD         (1),
      .READY_PERCENT(100),
      .READBACKS    (400),
      .SERVICE_SLOTS(37),
      .STATUS_PERIOD(0)
  ) u_bench ();
endmodule
