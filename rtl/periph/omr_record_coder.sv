// Delta coder of event records, with header and trailer payloads.
`include "omr_assert.svh"

module omr_record_coder
  import omr_pkg::*;
#(
    localparam int unsigned PREFIX_W = 2 + COL_W + ROW_W + REGION_W,
    localparam int unsigned BODY_W   = PIXELS_PER_REGION * (1 + TOT_W),
    localparam int unsigned CODE_W   = PREFIX_W + BODY_W,
    localparam int unsigned CHUNK_W  = 2 * CODE_W,
    localparam int unsigned LENGTH_W = $clog2(CHUNK_W + 1)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic      [CHIP_ID_W-1:0] chip_id_i,
    input  logic                      beat_valid_i,
    input  evt_beat_t                 beat_i,
    output logic                      beat_ready_o,
    output logic                      item_valid_o,
    output evt_kind_e                 item_kind_o,
    output logic      [  CHUNK_W-1:0] item_bits_o,    // control payload in the top 64 bits
    output logic      [ LENGTH_W-1:0] item_length_o,
    input  logic                      item_ready_i,
    output logic                      busy_o
);

  localparam int unsigned CODE_LENGTH_W = $clog2(CODE_W + 1);
  localparam int unsigned SAME_CORE_W = 1 + REGION_W;
  localparam int unsigned SAME_COLUMN_W = 2 + ROW_W + REGION_W;

  `OMR_ASSERT_INIT(a_chunk_holds_block, CHUNK_W >= BLOCK_W)

  typedef struct packed {
    logic [CODE_W-1:0]        bits;    // left aligned
    logic [CODE_LENGTH_W-1:0] length;
  } record_code_t;

  // ToT of the hit pixels only, pixel 0 first, left aligned behind the hit map.
  function automatic logic [BODY_W-1:0] record_body(logic [PIXELS_PER_REGION-1:0] hit_map,
                                                    logic [PIXELS_PER_REGION-1:0][TOT_W-1:0] tot);
    logic [PIXELS_PER_REGION*TOT_W-1:0] packed_tot;
    packed_tot = '0;
    for (int pixel = PIXELS_PER_REGION - 1; pixel >= 0; pixel--) begin
      if (hit_map[pixel]) begin
        packed_tot = {tot[pixel], packed_tot[PIXELS_PER_REGION*TOT_W-1:TOT_W]};
      end
    end
    return {hit_map, packed_tot};
  endfunction

  function automatic record_code_t code_record(pix_record_t record, logic [COL_W-1:0] last_column,
                                               logic [ROW_W-1:0] last_row,
                                               logic [REGION_W-1:0] last_region, logic first);
    record_code_t                     code;
    logic         [     PREFIX_W-1:0] prefix;
    logic         [CODE_LENGTH_W-1:0] prefix_length;
    logic         [        COL_W-1:0] column_step;
    logic         [        ROW_W-1:0] row_step;
    logic         [     REGION_W-1:0] region_step;

    column_step = record.column - last_column;
    row_step = record.core_row - last_row;
    region_step = record.region - last_region;

    if (first || (record.column != last_column)) begin
      prefix = {2'b11, column_step, record.core_row, record.region};
      prefix_length = CODE_LENGTH_W'(PREFIX_W);
    end else if (record.core_row != last_row) begin
      prefix = {2'b10, row_step, record.region, (PREFIX_W - SAME_COLUMN_W)'(0)};
      prefix_length = CODE_LENGTH_W'(SAME_COLUMN_W);
    end else begin
      prefix = {1'b0, region_step, (PREFIX_W - SAME_CORE_W)'(0)};
      prefix_length = CODE_LENGTH_W'(SAME_CORE_W);
    end

    code.bits = {prefix, BODY_W'(0)} |
        ({record_body(record.hit_map, record.tot), PREFIX_W'(0)} >> prefix_length);
    code.length = prefix_length + CODE_LENGTH_W'(PIXELS_PER_REGION) +
        CODE_LENGTH_W'(TOT_W * $countones(record.hit_map));
    return code;
  endfunction

  // STAGE 1: CODE EACH RECORD
  logic                             code_valid_q;
  evt_kind_e                        code_kind_q;
  logic         [      CHUNK_W-1:0] code_bits_q;
  logic         [CODE_LENGTH_W-1:0] first_length_q;
  logic         [CODE_LENGTH_W-1:0] second_length_q;
  logic                             code_ready;
  logic                             take_beat;

  logic         [        COL_W-1:0] last_column_q;
  logic         [        ROW_W-1:0] last_row_q;
  logic         [     REGION_W-1:0] last_region_q;
  logic                             first_q;  // next record opens the event
  logic                             in_event_q;
  logic         [       L1ID_W-1:0] l1id_q;
  logic         [      COUNT_W-1:0] count_q;

  record_code_t                     first_code;
  record_code_t                     second_code;
  logic         [        COL_W-1:0] beat_column;
  logic         [        ROW_W-1:0] beat_row;
  logic         [     REGION_W-1:0] beat_region;
  logic         [      COUNT_W-1:0] count_next;
  logic         [      BLOCK_W-1:0] control_payload;

  assign take_beat = beat_valid_i && beat_ready_o;
  assign beat_ready_o = !code_valid_q || code_ready;

  // The first record of an event is coded against column zero.
  assign first_code = code_record(
      beat_i.record[0], first_q ? '0 : last_column_q, last_row_q, last_region_q, first_q
  );
  assign second_code = code_record(
      beat_i.record[1],
      beat_i.record[0].column,
      beat_i.record[0].core_row,
      beat_i.record[0].region,
      1'b0
  );
  assign beat_column = beat_i.valid[1] ? beat_i.record[1].column : beat_i.record[0].column;
  assign beat_row = beat_i.valid[1] ? beat_i.record[1].core_row : beat_i.record[0].core_row;
  assign beat_region = beat_i.valid[1] ? beat_i.record[1].region : beat_i.record[0].region;
  assign count_next = count_q + COUNT_W'(beat_i.valid[0]) + COUNT_W'(beat_i.valid[1]);

  always_comb begin
    control_payload = '0;
    if (beat_i.kind == EVT_HEADER) begin
      control_payload = {
        BLK_HEADER,
        chip_id_i,
        beat_i.header.l1id,
        beat_i.header.bcid,
        beat_i.header.trigger_tag,
        beat_i.header.position,
        beat_i.header.empty,
        beat_i.header.coalesced,
        beat_i.header.lost,
        11'h000
      };
    end else begin
      control_payload = {
        BLK_TRAILER,
        chip_id_i,
        l1id_q,
        count_q,
        beat_i.trailer.truncated,
        beat_i.trailer.duplicate,
        beat_i.trailer.timeout,
        beat_i.trailer.stale,
        beat_i.trailer.tag_error,
        16'h0000
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_valid_q <= 1'b0;
      code_kind_q <= EVT_HEADER;
      last_column_q <= '0;
      last_row_q <= '0;
      last_region_q <= '0;
      first_q <= 1'b1;
      in_event_q <= 1'b0;
      l1id_q <= '0;
      count_q <= '0;
    end else begin
      if (take_beat) begin
        code_valid_q <= 1'b1;
        code_kind_q  <= beat_i.kind;
      end else if (code_ready) begin
        code_valid_q <= 1'b0;
      end

      if (take_beat) begin
        unique case (beat_i.kind)
          EVT_HEADER: begin
            first_q <= 1'b1;
            in_event_q <= 1'b1;
            l1id_q <= beat_i.header.l1id;
            count_q <= '0;
          end
          EVT_RECORDS: begin
            if (beat_i.valid[0]) begin
              last_column_q <= beat_column;
              last_row_q <= beat_row;
              last_region_q <= beat_region;
              first_q <= 1'b0;
            end
            count_q <= count_next;
          end
          default: begin
            in_event_q <= 1'b0;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_beat) begin
      if (beat_i.kind == EVT_RECORDS) begin
        code_bits_q <= {first_code.bits, beat_i.valid[1] ? second_code.bits : CODE_W'(0)};
        first_length_q <= beat_i.valid[0] ? first_code.length : '0;
        second_length_q <= beat_i.valid[1] ? second_code.length : '0;
      end else begin
        code_bits_q <= {control_payload, (CHUNK_W - BLOCK_W)'(0)};
        first_length_q <= '0;
        second_length_q <= '0;
      end
    end
  end

  // STAGE 2: JOIN THE TWO CODES
  logic                     item_valid_q;
  evt_kind_e                item_kind_q;
  logic      [ CHUNK_W-1:0] item_bits_q;
  logic      [LENGTH_W-1:0] item_length_q;
  logic      [ CHUNK_W-1:0] joined_bits;

  assign code_ready = !item_valid_q || item_ready_i;
  assign joined_bits = {code_bits_q[CHUNK_W-1:CODE_W], CODE_W'(0)} |
      ({code_bits_q[CODE_W-1:0], CODE_W'(0)} >> first_length_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_valid_q <= 1'b0;
      item_kind_q  <= EVT_HEADER;
    end else if (code_ready) begin
      item_valid_q <= code_valid_q;
      item_kind_q  <= code_kind_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (code_ready && code_valid_q) begin
      item_bits_q   <= (code_kind_q == EVT_RECORDS) ? joined_bits : code_bits_q;
      item_length_q <= LENGTH_W'(first_length_q) + LENGTH_W'(second_length_q);
    end
  end

  assign item_valid_o = item_valid_q;
  assign item_kind_o = item_kind_q;
  assign item_bits_o = item_bits_q;
  assign item_length_o = item_length_q;
  assign busy_o = code_valid_q || item_valid_q;

  // INPUT PROTOCOL
  `OMR_ASSERT(a_kind_legal,
              beat_valid_i |-> beat_i.kind inside {EVT_HEADER, EVT_RECORDS, EVT_TRAILER}, clk_i,
              rst_ni)
  `OMR_ASSERT(a_header_between_events, take_beat && beat_i.kind == EVT_HEADER |-> !in_event_q,
              clk_i, rst_ni)
  `OMR_ASSERT(a_body_inside_event, take_beat && beat_i.kind != EVT_HEADER |-> in_event_q, clk_i,
              rst_ni)
  `OMR_ASSERT(a_slot_order, take_beat && beat_i.kind == EVT_RECORDS |-> beat_i.valid != 2'b10,
              clk_i, rst_ni)
  `OMR_ASSERT(a_trailer_count,
              take_beat && beat_i.kind == EVT_TRAILER |-> beat_i.trailer.count == count_q, clk_i,
              rst_ni)
  `OMR_ASSERT(a_beat_held, beat_valid_i && !beat_ready_o |=> beat_valid_i && $stable(beat_i),
              clk_i, rst_ni)
  `OMR_ASSERT(a_item_held, item_valid_o && !item_ready_i |=> item_valid_o && $stable(item_bits_o),
              clk_i, rst_ni)

endmodule
