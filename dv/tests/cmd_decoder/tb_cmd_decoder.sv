// Directed command decoder tests: lock, frame types, errors, slips, flips, upsets and reset.
module tb_cmd_decoder;

  cmd_decoder_bench #(.SUITE("directed")) u_bench ();

endmodule
