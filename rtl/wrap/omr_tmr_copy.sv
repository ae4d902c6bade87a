// One copy of a triplicated register, kept as its own module through synthesis.
`include "omr_assert.svh"

// The three copies have identical inputs, so synthesis would merge them into one
// flop if they sat in one module. keep_hierarchy stops that, and the elaboration
// check counts the copies.
(* keep_hierarchy *)
module omr_tmr_copy #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  logic [WIDTH-1:0] value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q <= RESET_VALUE;
    end else begin
      value_q <= d_i;
    end
  end

  assign q_o = value_q;

  `OMR_ASSERT_KNOWN(a_value_known, value_q, clk_i, rst_ni)

endmodule
