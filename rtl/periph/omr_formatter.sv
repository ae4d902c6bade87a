// Data formatter: event blocks, readback and status blocks, and the service share.
`include "omr_assert.svh"

module omr_formatter
  import omr_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      bx_strobe_i,
    input  logic      [CHIP_ID_W-1:0] chip_id_i,
    input  logic                      evt_valid_i,
    input  evt_beat_t                 evt_i,
    output logic                      evt_ready_o,
    input  logic                      readback_valid_i,
    input  readback_t                 readback_i,
    output logic                      readback_ready_o,
    input  status_t                   status_i,
    input  logic      [          7:0] service_slots_i,
    input  logic      [         15:0] status_period_i,
    output logic                      block_valid_o,
    output block_t                    block_o,
    input  logic                      block_ready_i
);

  localparam int unsigned CHUNK_W = 2 * (2 + COL_W + ROW_W + REGION_W +
                                         PIXELS_PER_REGION * (1 + TOT_W));
  localparam int unsigned LENGTH_W = $clog2(CHUNK_W + 1);

  // INPUT BUFFERS
  logic      beat_valid;
  logic      beat_ready;
  evt_beat_t beat;
  logic      readback_valid;
  logic      readback_ready;
  readback_t readback;

  omr_skid #(
      .T(evt_beat_t)
  ) u_beat_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (evt_valid_i),
      .in_ready_o (evt_ready_o),
      .in_data_i  (evt_i),
      .out_valid_o(beat_valid),
      .out_ready_i(beat_ready),
      .out_data_o (beat)
  );

  omr_skid #(
      .T(readback_t)
  ) u_readback_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (readback_valid_i),
      .in_ready_o (readback_ready_o),
      .in_data_i  (readback_i),
      .out_valid_o(readback_valid),
      .out_ready_i(readback_ready),
      .out_data_o (readback)
  );

  // EVENT BLOCKS
  logic                     item_valid;
  logic                     item_ready;
  evt_kind_e                item_kind;
  logic      [ CHUNK_W-1:0] item_bits;
  logic      [LENGTH_W-1:0] item_length;
  logic                     coder_busy;
  logic                     packer_busy;
  logic                     event_valid;
  logic                     event_ready;
  block_t                   event_block;

  omr_record_coder u_coder (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .chip_id_i    (chip_id_i),
      .beat_valid_i (beat_valid),
      .beat_i       (beat),
      .beat_ready_o (beat_ready),
      .item_valid_o (item_valid),
      .item_kind_o  (item_kind),
      .item_bits_o  (item_bits),
      .item_length_o(item_length),
      .item_ready_i (item_ready),
      .busy_o       (coder_busy)
  );

  omr_bit_packer #(
      .CHUNK_W(CHUNK_W)
  ) u_packer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .item_valid_i (item_valid),
      .item_kind_i  (item_kind),
      .item_bits_i  (item_bits),
      .item_length_i(item_length),
      .item_ready_o (item_ready),
      .block_valid_o(event_valid),
      .block_o      (event_block),
      .block_ready_i(event_ready),
      .busy_o       (packer_busy)
  );

  // STATUS TIMER
  // A status block that is still waiting when the next one is due takes the
  // newer fields, so at most one status block is ever pending.
  logic    [15:0] crossing_count_q;
  logic           status_due;
  logic           status_pending_q;
  status_t        status_q;
  logic           status_sent;

  assign status_due = bx_strobe_i && (status_period_i != '0) &&
      (crossing_count_q >= status_period_i - 16'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crossing_count_q <= '0;
      status_pending_q <= 1'b0;
    end else begin
      if (bx_strobe_i) begin
        crossing_count_q <= (status_due || status_period_i == '0) ? '0 : crossing_count_q + 16'd1;
      end
      if (status_due) begin
        status_pending_q <= 1'b1;
      end else if (status_sent) begin
        status_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (status_due) begin
      status_q <= status_i;
    end
  end

  // SERVICE SHARE
  logic   [7:0] slots_limit;
  logic   [7:0] since_service_q;  // blocks written since the last service block
  logic         data_waiting;
  logic         share_open;
  logic         status_turn_q;
  logic         pick_status;
  logic         service_go;
  logic         out_valid;
  logic         out_ready;
  block_t       out_block;
  block_t       service_block;

  assign slots_limit = (service_slots_i < 8'(MIN_SERVICE_SLOTS)) ? 8'(MIN_SERVICE_SLOTS) :
      service_slots_i;
  assign data_waiting = evt_valid_i || beat_valid || coder_busy || packer_busy;
  assign share_open = !data_waiting || (since_service_q >= slots_limit - 8'd1);
  assign pick_status = status_pending_q && (!readback_valid || status_turn_q);
  assign service_go = (status_pending_q || readback_valid) && share_open && out_ready;
  assign status_sent = service_go && pick_status;
  assign readback_ready = service_go && !pick_status;

  always_comb begin
    service_block.control = 1'b1;
    if (pick_status) begin
      service_block.payload = {
        BLK_STATUS,
        chip_id_i,
        status_q.cmd_locked,
        status_q.l1id,
        status_q.bcid,
        status_q.lost_hits,
        4'h0
      };
    end else begin
      service_block.payload = {BLK_READBACK, chip_id_i, readback.addr, readback.data, 29'h0};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_service_q <= '1;
      status_turn_q   <= 1'b0;
    end else begin
      if (service_go) begin
        since_service_q <= '0;
        status_turn_q   <= !pick_status;
      end else if (out_valid && out_ready && since_service_q != '1) begin
        since_service_q <= since_service_q + 8'd1;
      end
    end
  end

  // OUTPUT
  assign event_ready = out_ready && !service_go;
  assign out_valid   = service_go || event_valid;
  assign out_block   = service_go ? service_block : event_block;

  omr_skid #(
      .T(block_t)
  ) u_block_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_valid),
      .in_ready_o (out_ready),
      .in_data_i  (out_block),
      .out_valid_o(block_valid_o),
      .out_ready_i(block_ready_i),
      .out_data_o (block_o)
  );

  `OMR_ASSERT(a_share_kept, service_go && data_waiting |-> since_service_q >= slots_limit - 8'd1,
              clk_i, rst_ni)
  `OMR_ASSERT(a_service_source, service_go |-> (pick_status ? status_pending_q : readback_valid),
              clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_block_known, block_valid_o ? block_o : '0, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_ready_known, block_ready_i, clk_i, rst_ni)

endmodule
