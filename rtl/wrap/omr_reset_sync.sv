// Reset synchronizer and distribution stage that asserts at once and releases after STAGES clocks.
`include "omr_assert.svh"

module omr_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  `OMR_ASSERT_INIT(a_stages_min, STAGES >= 1)

  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= STAGES'({sync_q, 1'b1});
    end
  end

`ifdef SYNTHESIS
  assign rst_no = sync_q[STAGES-1];
`else
  // A simulated flop starts at a random value and is cleared only on an edge
  // of rst_ni, so a stage that starts low never passes the clear on and the
  // stages behind it run on random state. The gate holds the output low while
  // rst_ni is low, as the asynchronous clear does in silicon.
  assign rst_no = sync_q[STAGES-1] & rst_ni;
`endif

endmodule
