// Two checks that fail whenever bad_i is high, for the mask self-check.
`include "omr_assert.svh"

module omr_mask_probe (
    input logic clk_i,
    input logic rst_ni,
    input logic bad_i
);

  `OMR_ASSERT(a_probe, !bad_i, clk_i, rst_ni)
  `OMR_ASSERT(a_other, !bad_i, clk_i, rst_ni)
  `OMR_COVER(c_bad, bad_i, clk_i, rst_ni)

endmodule
