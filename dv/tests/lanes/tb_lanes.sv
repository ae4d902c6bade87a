// Four lanes under full load, with skewed and swapped lanes at the receiver.
module tb_lanes;
  fmt_bench #(
      .WITH_LANES   (1),
      .EVENTS       (1500),
      .LOAD         (1),
      .READBACKS    (200),
      .SERVICE_SLOTS(24),
      .STATUS_PERIOD(7),
      .LANE_MODE    (2),
      .MARKER_PERIOD(16),
      .SKEW         (1)
  ) u_bench ();
endmodule
