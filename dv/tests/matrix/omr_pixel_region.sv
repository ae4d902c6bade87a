// Test double of the pixel region with no buffer entries: every leading edge is lost and counted.
`include "omr_assert.svh"

module omr_pixel_region
  import omr_pkg::*;
#(
    parameter int unsigned BUFFER_DEPTH = 8
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  bcast_t                                    bcast_i,
    input  logic   [PIXELS_PER_REGION-1:0]            discriminator_i,
    input  logic   [PIXELS_PER_REGION-1:0]            enable_i,
    input  logic   [            TAG_W-1:0]            read_tag_i,
    input  logic                                      read_active_i,
    output logic                                      tagged_o,
    output logic                                      readable_o,
    output logic   [PIXELS_PER_REGION-1:0]            hit_map_o,
    output logic   [PIXELS_PER_REGION-1:0][TOT_W-1:0] tot_o,
    input  logic                                      read_i,
    output logic   [                  2:0]            lost_o,
    output logic                                      match_o,
    output logic   [            TAG_W-1:0]            match_tag_o
);

  logic [PIXELS_PER_REGION-1:0] sample;
  logic [PIXELS_PER_REGION-1:0] sample_q;
  logic [PIXELS_PER_REGION-1:0] rising;
  logic [                  2:0] lost_q;

  assign sample = discriminator_i & enable_i;
  assign rising = sample & ~sample_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
      lost_q   <= '0;
    end else begin
      lost_q <= '0;
      if (bcast_i.bx_strobe) begin
        sample_q <= sample;
        lost_q   <= 3'($countones(rising));
      end
    end
  end

  assign tagged_o = 1'b0;
  assign readable_o = 1'b0;
  assign hit_map_o = '0;
  assign tot_o = '0;
  assign lost_o = lost_q;
  assign match_o = 1'b0;
  assign match_tag_o = '0;

  // The double ignores the rest of its inputs.
  logic unused;

  assign unused = ^{bcast_i, read_tag_i, read_active_i, read_i, BUFFER_DEPTH[0]};

  `OMR_ASSERT(a_no_read, !read_i, clk_i, rst_ni)

endmodule
