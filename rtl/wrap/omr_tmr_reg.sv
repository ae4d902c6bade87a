// Triplicated register with a majority voter and scrubbing.
`include "omr_assert.svh"

module omr_tmr_reg #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o,
    output logic             corrected_o  // a copy disagreed and was rewritten
);

  // COPIES
  // The keep attribute stops synthesis from merging the copies, which have
  // identical inputs and would otherwise collapse into one flop and a wire.
  (* keep *) logic [WIDTH-1:0] copy_a_q;
  (* keep *) logic [WIDTH-1:0] copy_b_q;
  (* keep *) logic [WIDTH-1:0] copy_c_q;
  logic [WIDTH-1:0] voted;
  logic [WIDTH-1:0] next_d;

  assign voted = (copy_a_q & copy_b_q) | (copy_b_q & copy_c_q) | (copy_a_q & copy_c_q);
  assign next_d = en_i ? d_i : voted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_a_q <= RESET_VALUE;
      copy_b_q <= RESET_VALUE;
      copy_c_q <= RESET_VALUE;
    end else begin
      copy_a_q <= next_d;
      copy_b_q <= next_d;
      copy_c_q <= next_d;
    end
  end

  assign q_o = voted;
  assign corrected_o = (copy_a_q != copy_b_q) || (copy_b_q != copy_c_q);

  `OMR_ASSERT_KNOWN(a_tmr_known, voted, clk_i, rst_ni)

endmodule
