// Two lanes under full load with a marker period below the minimum.
module tb_lanes_two;
  fmt_bench #(
      .WITH_LANES   (1),
      .EVENTS       (1500),
      .LOAD         (1),
      .READBACKS    (300),
      .STATUS_PERIOD(11),
      .LANE_MODE    (1),
      .MARKER_PERIOD(5)
  ) u_bench ();
endmodule
