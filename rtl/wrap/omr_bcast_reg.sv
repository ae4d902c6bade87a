// Broadcast register with triplicated timing fields and single setup fields.
`include "omr_assert.svh"

module omr_bcast_reg
  import omr_pkg::*;
(
    input  logic   clk_i,
    input  logic   rst_ni,
    input  bcast_t d_i,
    output bcast_t q_o,
    output logic   corrected_o  // a timing copy disagreed and is rewritten
);

  // FIELD SPLIT
  // Setup fields stay single, because the register file drives them every clock.
  bcast_timing_t timing_d;
  bcast_timing_t timing_q;
  bcast_setup_t  setup_d;
  bcast_setup_t  setup_q;

  always_comb begin
    timing_d.bx_strobe     = d_i.bx_strobe;
    timing_d.bx_stamp      = d_i.bx_stamp;
    timing_d.sample_strobe = d_i.sample_strobe;
    timing_d.expire_valid  = d_i.expire_valid;
    timing_d.expire_stamp  = d_i.expire_stamp;
    timing_d.trig_valid    = d_i.trig_valid;
    timing_d.trig_stamp    = d_i.trig_stamp;
    timing_d.trig_tag      = d_i.trig_tag;
    timing_d.flush         = d_i.flush;
    setup_d.tot_limit      = d_i.tot_limit;
    setup_d.tw_enable      = d_i.tw_enable;
    setup_d.tw_threshold   = d_i.tw_threshold;
    setup_d.pixcfg         = d_i.pixcfg;
  end

  // TIMING FIELDS
  omr_tmr_reg #(
      .WIDTH($bits(bcast_timing_t))
  ) u_timing (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (timing_d),
      .q_o        (timing_q),
      .corrected_o(corrected_o)
  );

  // SETUP FIELDS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q <= '0;
    end else begin
      setup_q <= setup_d;
    end
  end

  assign q_o = bcast_join(timing_q, setup_q);

  // ASSERTIONS
  // A field added to bcast_t must be placed in one of the two halves.
  `OMR_ASSERT_INIT(a_fields_covered, $bits(bcast_timing_t) + $bits(bcast_setup_t) == $bits(bcast_t))
  `OMR_ASSERT(a_one_clock, $past(rst_ni) |-> q_o == $past(d_i), clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_corrected_known, corrected_o, clk_i, rst_ni)

endmodule
