// Chain of broadcast registers that delays the broadcast by a fixed number of clocks.
`include "omr_assert.svh"

module omr_bcast_delay
  import omr_pkg::*;
#(
    parameter int unsigned STAGES  = 1,  // zero passes the broadcast straight through
    parameter bcast_t      CARRIED = '1  // bits that pass, the others leave as zero
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    input  bcast_t d_i,
    output bcast_t q_o,
    output logic   corrected_o  // a stage rewrote a timing copy
);

  // STAGES
  bcast_t [STAGES:0] chain;  // chain[0] is the input, chain[STAGES] the output
  logic   [STAGES:0] stage_corrected;

  assign chain[0] = d_i & CARRIED;
  assign stage_corrected[0] = 1'b0;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    omr_bcast_reg u_stage (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .d_i        (chain[stage]),
        .q_o        (chain[stage+1]),
        .corrected_o(stage_corrected[stage+1])
    );
  end

  assign q_o = chain[STAGES];
  assign corrected_o = |stage_corrected;

  // ASSERTIONS
  if (STAGES > 0) begin : g_check
    `OMR_ASSERT(a_latency, rst_ni [* STAGES] |=> q_o == ($past(d_i, STAGES) & CARRIED), clk_i,
                rst_ni)
  end

  `OMR_ASSERT_KNOWN(a_corrected_known, corrected_o, clk_i, rst_ni)

endmodule
