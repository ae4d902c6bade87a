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
    output logic             corrected_o  // a copy disagreed and is rewritten
);

  // COPIES
  // An upset is injected in a testbench through u_copy_a.value_q and its twins.
  logic [WIDTH-1:0] copy_a_q;
  logic [WIDTH-1:0] copy_b_q;
  logic [WIDTH-1:0] copy_c_q;
  logic [WIDTH-1:0] voted;
  logic [WIDTH-1:0] next_d;

  assign voted  = (copy_a_q & copy_b_q) | (copy_b_q & copy_c_q) | (copy_a_q & copy_c_q);
  assign next_d = en_i ? d_i : voted;

  omr_tmr_copy #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy_a (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (next_d),
      .q_o   (copy_a_q)
  );

  omr_tmr_copy #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy_b (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (next_d),
      .q_o   (copy_b_q)
  );

  omr_tmr_copy #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_copy_c (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (next_d),
      .q_o   (copy_c_q)
  );

  assign q_o = voted;
  assign corrected_o = (copy_a_q != copy_b_q) || (copy_b_q != copy_c_q);

  `OMR_ASSERT_KNOWN(a_tmr_known, voted, clk_i, rst_ni)

endmodule
