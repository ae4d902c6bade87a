// Two-stage sampler of asynchronous discriminator inputs.
`include "omr_assert.svh"

module omr_pixel_sampler #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             first_en_i,   // clock that ends on the sampling instant
    input  logic             second_en_i,  // the clock after it
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  // Each stage loads in its own clock of the crossing and holds for the
  // other seven. The pin is then sampled at one known instant, every flop
  // behind stage two sees one settled value per crossing, and the pixel flops
  // of the matrix toggle at most once per crossing. Stage one has the whole
  // clock before the second enable to resolve.
  logic [WIDTH-1:0] first_q;
  logic [WIDTH-1:0] second_q;

  // FIRST STAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= '0;
    end else if (first_en_i) begin
      first_q <= d_i;
    end
  end

  // SECOND STAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= '0;
    end else if (second_en_i) begin
      second_q <= first_q;
    end
  end

  assign q_o = second_q;

  // ASSERTIONS
  `OMR_ASSERT_KNOWN(a_enables_known, {first_en_i, second_en_i}, clk_i, rst_ni)
  `OMR_ASSERT(a_second_after_first, second_en_i |-> $past(first_en_i), clk_i, rst_ni)
  `OMR_ASSERT(a_stages_apart, !(first_en_i && second_en_i), clk_i, rst_ni)

endmodule
