// Random command streams with slips and flips on fixed seeds.
module tb_cmd_decoder_random;

  cmd_decoder_bench #(.SUITE("random")) u_bench ();

endmodule
