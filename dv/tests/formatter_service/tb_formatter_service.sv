// Formatter under full load with a service setting below the minimum and a short status period.
module tb_formatter_service;
  fmt_bench #(
      .EVENTS       (2000),
      .LOAD         (1),
      .READY_PERCENT(100),
      .READBACKS    (1000),
      .SERVICE_SLOTS(5),
      .STATUS_PERIOD(3)
  ) u_bench ();
endmodule
