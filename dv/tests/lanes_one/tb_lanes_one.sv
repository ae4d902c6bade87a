// One lane with gaps in the traffic, a long marker period and skewed lanes.
module tb_lanes_one;
  fmt_bench #(
      .WITH_LANES      (1),
      .EVENTS          (1200),
      .GAP_PERCENT     (20),
      .READBACKS       (100),
      .READBACK_PERCENT(2),
      .STATUS_PERIOD   (40),
      .LANE_MODE       (0),
      .MARKER_PERIOD   (100),
      .SKEW            (1)
  ) u_bench ();
endmodule
