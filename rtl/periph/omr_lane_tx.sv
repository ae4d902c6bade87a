// One output lane: parallel self-synchronizing scrambler and 66-to-32 gearbox.
`include "omr_assert.svh"

module omr_lane_tx
  import omr_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     bx_strobe_i,
    input  logic                     block_valid_i,
    input  block_t                   block_i,
    output logic                     need_o,         // next word would run short of bits
    output logic   [LANE_WORD_W-1:0] word_o
);

  localparam int unsigned SYNC_W = 2;
  localparam int unsigned FRAME_W = SYNC_W + BLOCK_W;
  localparam int unsigned SCRAMBLER_W = 58;
  localparam int unsigned SCRAMBLER_TAP = 39;
  localparam int unsigned GEAR_W = FRAME_W + LANE_WORD_W - 1;
  localparam int unsigned FILL_W = $clog2(GEAR_W + 1);
  localparam int unsigned SHIFT_W = $clog2(LANE_WORD_W);

  // SCRAMBLER
  // Payload bit 63 is sent first, so in the line below a higher index is an
  // earlier bit and the two taps sit 39 and 58 places above the bit.
  logic [        SCRAMBLER_W-1:0] history_q;  // last scrambled bits, newest in bit 0
  logic [BLOCK_W+SCRAMBLER_W-1:0] line;
  logic [            FRAME_W-1:0] frame_q;
  logic                           frame_valid_q;

  always_comb begin
    line = {history_q, block_i.payload};
    for (int position = BLOCK_W - 1; position >= 0; position--) begin
      line[position] = block_i.payload[position] ^ line[position+SCRAMBLER_TAP] ^
          line[position+SCRAMBLER_W];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '1;
      frame_valid_q <= 1'b0;
    end else begin
      frame_valid_q <= block_valid_i;
      if (block_valid_i) begin
        history_q <= line[SCRAMBLER_W-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (block_valid_i) begin
      frame_q <= {block_i.control ? SYNC_CONTROL : SYNC_DATA, line[BLOCK_W-1:0]};
    end
  end

  // GEARBOX
  logic [GEAR_W-1:0] gear_q;
  logic [FILL_W-1:0] fill_q;
  logic [LANE_WORD_W-1:0] word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gear_q <= '0;
      fill_q <= '0;
      word_q <= '0;
    end else if (frame_valid_q) begin
      gear_q <= gear_q | ({frame_q, (GEAR_W - FRAME_W)'(0)} >> fill_q[SHIFT_W-1:0]);
      fill_q <= fill_q + FILL_W'(FRAME_W);
    end else if (bx_strobe_i) begin
      gear_q <= gear_q << LANE_WORD_W;
      fill_q <= fill_q - FILL_W'(LANE_WORD_W);
      word_q <= gear_q[GEAR_W-1-:LANE_WORD_W];
    end
  end

  assign need_o = fill_q < FILL_W'(LANE_WORD_W);
  assign word_o = word_q;

  `OMR_ASSERT(a_frame_fits, frame_valid_q |-> fill_q < FILL_W'(LANE_WORD_W), clk_i, rst_ni)
  `OMR_ASSERT(a_frame_off_strobe, frame_valid_q |-> !bx_strobe_i, clk_i, rst_ni)
  `OMR_ASSERT(a_word_ready, bx_strobe_i |-> fill_q >= FILL_W'(LANE_WORD_W), clk_i, rst_ni)
  `OMR_ASSERT(a_tail_clear, (gear_q << fill_q) == '0, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_valid_known, block_valid_i, clk_i, rst_ni)

endmodule
