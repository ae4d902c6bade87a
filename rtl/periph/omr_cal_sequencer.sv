// Injection sequencer: one strobe crossing a programmed delay after the command.
`include "omr_assert.svh"

module omr_cal_sequencer
  import omr_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  bx_strobe_i,
    input  logic                  cal_i,
    input  logic [           7:0] cal_delay_i,
    input  logic [CAL_FINE_W-1:0] cal_fine_delay_i,
    output logic                  cal_inject_o,
    output logic [CAL_FINE_W-1:0] cal_fine_delay_o
);

  logic                  pending_q;
  logic                  pending_d;
  logic [           7:0] remaining_q;  // crossing ends left before the strobe crossing
  logic [           7:0] remaining_d;
  logic [CAL_FINE_W-1:0] code_q;
  logic [CAL_FINE_W-1:0] code_d;
  logic                  inject_q;
  logic                  inject_d;
  logic [CAL_FINE_W-1:0] out_code_q;
  logic [CAL_FINE_W-1:0] out_code_d;

  // SEQUENCE
  // The command arrives in phase 1 of the crossing after its decision, too late
  // for that crossing, so a delay of zero is run as one.
  always_comb begin
    pending_d   = pending_q;
    remaining_d = remaining_q;
    code_d      = code_q;
    inject_d    = inject_q;

    if (bx_strobe_i) begin
      inject_d = pending_q && (remaining_q == 8'd1);
      if (pending_q) begin
        if (remaining_q == 8'd1) begin
          pending_d = 1'b0;
        end else begin
          remaining_d = remaining_q - 8'd1;
        end
      end
    end

    // restart on a new command
    if (cal_i) begin
      pending_d   = 1'b1;
      remaining_d = (cal_delay_i == '0) ? 8'd1 : cal_delay_i;
      code_d      = cal_fine_delay_i;
    end
  end

  // FINE-DELAY CODE
  // The code follows the latest command, but never changes inside a strobe crossing.
  always_comb begin
    out_code_d = out_code_q;
    if (bx_strobe_i || !inject_q) begin
      out_code_d = code_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= 1'b0;
      remaining_q <= '0;
      code_q      <= '0;
      inject_q    <= 1'b0;
      out_code_q  <= '0;
    end else begin
      pending_q   <= pending_d;
      remaining_q <= remaining_d;
      code_q      <= code_d;
      inject_q    <= inject_d;
      out_code_q  <= out_code_d;
    end
  end

  assign cal_inject_o     = inject_q;
  assign cal_fine_delay_o = out_code_q;

  // ASSERTIONS
  `OMR_ASSERT(a_cal_off_strobe, !(cal_i && bx_strobe_i), clk_i, rst_ni)
  `OMR_ASSERT(a_inject_whole_crossing, $changed(inject_q) |-> $past(bx_strobe_i), clk_i, rst_ni)
  `OMR_ASSERT(a_code_held, inject_q && !$past(bx_strobe_i) |-> $stable(out_code_q), clk_i, rst_ni)
  `OMR_ASSERT(a_pending_count, !pending_q || remaining_q != '0, clk_i, rst_ni)

endmodule
