// Bit accumulator that cuts coded records into 64-bit data blocks.
`include "omr_assert.svh"

module omr_bit_packer
  import omr_pkg::*;
#(
    parameter  int unsigned CHUNK_W  = 76,
    localparam int unsigned LENGTH_W = $clog2(CHUNK_W + 1)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     item_valid_i,
    input  evt_kind_e                item_kind_i,
    input  logic      [ CHUNK_W-1:0] item_bits_i,
    input  logic      [LENGTH_W-1:0] item_length_i,
    output logic                     item_ready_o,
    output logic                     block_valid_o,
    output block_t                   block_o,
    input  logic                     block_ready_i,
    output logic                     busy_o
);

  // A chunk is taken only while fewer than 64 bits remain after this
  // clock's block, so the register never holds more than 63 + CHUNK_W bits.
  localparam int unsigned ACC_W = BLOCK_W + CHUNK_W;
  localparam int unsigned FILL_W = $clog2(ACC_W + 1);
  localparam int unsigned SHIFT_W = $clog2(BLOCK_W);

  `OMR_ASSERT_INIT(a_chunk_width, CHUNK_W >= BLOCK_W && CHUNK_W < 2 * BLOCK_W)

  logic [ACC_W-1:0] acc_q;
  logic [ACC_W-1:0] acc_d;
  logic [FILL_W-1:0] fill_q;
  logic [FILL_W-1:0] fill_d;

  // BLOCK SELECTION
  logic full;
  logic records;
  logic control;
  logic flush;
  logic send_control;
  logic send_data;
  logic take_records;

  assign full = fill_q >= FILL_W'(BLOCK_W);
  assign records = item_valid_i && (item_kind_i == EVT_RECORDS);
  assign control = item_valid_i && (item_kind_i != EVT_RECORDS);
  assign flush = control && (item_kind_i == EVT_TRAILER) && !full && (fill_q != '0);
  assign send_control = control && (fill_q == '0);
  assign send_data = (full || flush) && block_ready_i;
  assign take_records = records && (!full || (fill_q < FILL_W'(2 * BLOCK_W) && block_ready_i));

  assign block_valid_o = full || flush || send_control;
  assign block_o.control = !(full || flush);
  assign block_o.payload = (full || flush) ? acc_q[ACC_W-1-:BLOCK_W] :
      item_bits_i[CHUNK_W-1-:BLOCK_W];
  assign item_ready_o = take_records || (send_control && block_ready_i);

  // ACCUMULATOR
  // The new chunk always lands at fill modulo 64: either nothing leaves
  // (fill below 64) or one block leaves (fill 64 to 127).
  always_comb begin
    acc_d  = acc_q;
    fill_d = fill_q;
    if (send_data) begin
      if (flush) begin
        acc_d  = '0;
        fill_d = '0;
      end else begin
        acc_d  = acc_q << BLOCK_W;
        fill_d = fill_q - FILL_W'(BLOCK_W);
      end
    end
    if (take_records) begin
      acc_d  = acc_d | ({item_bits_i, BLOCK_W'(0)} >> fill_q[SHIFT_W-1:0]);
      fill_d = fill_d + FILL_W'(item_length_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q  <= '0;
      fill_q <= '0;
    end else begin
      acc_q  <= acc_d;
      fill_q <= fill_d;
    end
  end

  assign busy_o = item_valid_i || (fill_q != '0);

  `OMR_ASSERT(a_fill_range, fill_q < FILL_W'(ACC_W), clk_i, rst_ni)
  `OMR_ASSERT(a_tail_clear, (acc_q << fill_q) == '0, clk_i, rst_ni)
  `OMR_ASSERT(a_header_aligned, control && item_kind_i == EVT_HEADER |-> fill_q == '0, clk_i,
              rst_ni)
  `OMR_ASSERT(a_length_range, records |-> item_length_i <= LENGTH_W'(CHUNK_W), clk_i, rst_ni)
  `OMR_ASSERT(a_block_held, block_valid_o && !block_ready_i |=> block_valid_o && $stable(block_o),
              clk_i, rst_ni)

endmodule
