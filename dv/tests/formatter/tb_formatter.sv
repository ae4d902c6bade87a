// Formatter alone under random traffic, back-pressure, service blocks and a full-matrix event.
module tb_formatter;
  import omr_pkg::*;

  fmt_bench #(
      .EVENTS          (3000),
      .GAP_PERCENT     (30),
      .READY_PERCENT   (60),
      .READBACKS       (300),
      .READBACK_PERCENT(4),
      .SERVICE_SLOTS   (0),
      .STATUS_PERIOD   (5),
      .LONG_RECORDS    (MAX_CORE_COLS * MAX_CORE_ROWS * REGIONS_PER_CORE)
  ) u_bench ();
endmodule
