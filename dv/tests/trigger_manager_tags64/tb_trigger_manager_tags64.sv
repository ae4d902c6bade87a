// Trigger and tag manager bench at NUM_TAGS and MAX_LATENCY set from vflags.
module tb_trigger_manager_tags64 #(
    parameter int unsigned NUM_TAGS    = 32,
    parameter int unsigned MAX_LATENCY = 500
);

  tb_trigger_manager #(
      .NUM_TAGS   (NUM_TAGS),
      .MAX_LATENCY(MAX_LATENCY)
  ) bench ();

endmodule
