// Formatter alone under random traffic, back-pressure, readbacks and status blocks.
module tb_formatter;
  fmt_bench #(
      .EVENTS          (3000),
      .GAP_PERCENT     (30),
      .READY_PERCENT   (60),
      .READBACKS       (300),
      .READBACK_PERCENT(4),
      .SERVICE_SLOTS   (0),
      .STATUS_PERIOD   (5)
  ) u_bench ();
endmodule
