// Lane-count changes in the middle of full-load traffic, with skewed lanes.
module tb_lanes_change;
  fmt_bench #(
      .WITH_LANES   (1),
      .EVENTS       (3000),
      .LOAD         (1),
      .READBACKS    (300),
      .STATUS_PERIOD(13),
      .LANE_MODE    (2),
      .MODE_CHANGES (8),
      .MARKER_PERIOD(20),
      .SKEW         (1)
  ) u_bench ();
endmodule
