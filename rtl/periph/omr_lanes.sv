// Output lanes: block slots, striping, alignment markers and idle fill.
`include "omr_assert.svh"

module omr_lanes
  import omr_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    bx_strobe_i,
    input  lane_mode_e                              lane_mode_i,
    input  logic       [     15:0]                  marker_period_i,
    input  logic                                    block_valid_i,
    input  block_t                                  block_i,
    output logic                                    block_ready_o,
    output logic       [LANES-1:0][LANE_WORD_W-1:0] lane_word_o
);

  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned MIN_MARKER_PERIOD = 16;

  // A slot is opened in phase 0, takes one FIFO block per clock in phases 1
  // to 4 and reaches the lanes in phase 5, so the frame is in every gearbox
  // before the strobe of phase 7.
  localparam logic [PHASE_W-1:0] OPEN_PHASE = 3'd0;
  localparam logic [PHASE_W-1:0] FETCH_PHASE = 3'd1;
  localparam logic [PHASE_W-1:0] SEND_PHASE = 3'd5;

  `OMR_ASSERT_INIT(a_fetch_fits, 32'(FETCH_PHASE) + LANES <= 32'(SEND_PHASE))

  // PHASE
  // The counter locks to the first strobe after reset, whose phase depends on
  // how the crossing counter leaves reset, so the phase check waits for it.
  logic [PHASE_W-1:0] phase_q;
  logic               locked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q  <= '0;
      locked_q <= 1'b0;
    end else begin
      phase_q  <= bx_strobe_i ? '0 : phase_q + 1'b1;
      locked_q <= locked_q || bx_strobe_i;
    end
  end

  // SLOT CONTROL
  logic       [LANES-1:0] lane_need;
  logic                   slot_open;
  logic                   slot_q;
  logic                   marker_q;
  logic                   marker_now;
  logic       [     15:0] slot_count_q;  // slots since the last marker
  logic       [     15:0] marker_count_q;
  logic       [     15:0] marker_limit;
  lane_mode_e             mode_q;
  lane_mode_e             mode_next;
  logic       [ LANE_W:0] active_lanes;
  logic       [ LANE_W:0] fetch_lane;
  logic                   send;

  // Unused code 3 of the mode field acts as four lanes.
  assign mode_next = (lane_mode_i == LANES_ONE || lane_mode_i == LANES_TWO) ? lane_mode_i :
      LANES_FOUR;
  assign marker_limit = (marker_period_i < 16'(MIN_MARKER_PERIOD)) ? 16'(MIN_MARKER_PERIOD) :
      marker_period_i;

  assign slot_open = (phase_q == OPEN_PHASE) && lane_need[0];
  assign marker_now = (slot_count_q == '0);
  assign send = slot_q && (phase_q == SEND_PHASE);

  always_comb begin
    unique case (mode_q)
      LANES_ONE: active_lanes = (LANE_W + 1)'(1);
      LANES_TWO: active_lanes = (LANE_W + 1)'(2);
      default:   active_lanes = (LANE_W + 1)'(LANES);
    endcase
  end

  assign fetch_lane = (LANE_W + 1)'(phase_q - FETCH_PHASE);
  assign block_ready_o = slot_q && !marker_q && (phase_q >= FETCH_PHASE) &&
      (fetch_lane < active_lanes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= 1'b0;
      marker_q <= 1'b0;
      slot_count_q <= '0;
      marker_count_q <= '0;
      mode_q <= LANES_FOUR;
    end else begin
      if (slot_open) begin
        slot_q <= 1'b1;
        marker_q <= marker_now;
        slot_count_q <= (slot_count_q >= marker_limit - 16'd1) ? '0 : slot_count_q + 16'd1;
        if (marker_now) begin
          marker_count_q <= marker_count_q + 16'd1;
          mode_q <= mode_next;
        end
      end else if (send) begin
        slot_q <= 1'b0;
      end
    end
  end

  // LANE BLOCKS
  block_t [LANES-1:0] lane_block_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    block_t marker_block;
    block_t idle_block;

    assign marker_block.control = 1'b1;
    assign marker_block.payload = {BLK_MARKER, LANE_W'(lane), mode_next, marker_count_q, 36'h0};
    assign idle_block.control   = 1'b1;
    assign idle_block.payload   = {BLK_IDLE, 56'h0};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lane_block_q[lane] <= idle_block;
      end else if (slot_open) begin
        lane_block_q[lane] <= marker_now ? marker_block : idle_block;
      end else if (block_ready_o && block_valid_i && fetch_lane == (LANE_W + 1)'(lane)) begin
        lane_block_q[lane] <= block_i;
      end
    end

    omr_lane_tx u_lane_tx (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .bx_strobe_i  (bx_strobe_i),
        .block_valid_i(send),
        .block_i      (lane_block_q[lane]),
        .need_o       (lane_need[lane]),
        .word_o       (lane_word_o[lane])
    );
  end

  `OMR_ASSERT(a_strobe_phase, bx_strobe_i && locked_q |-> phase_q == 3'(PHASES - 1), clk_i, rst_ni)
  `OMR_ASSERT(a_lanes_in_step, lane_need == '0 || lane_need == '1, clk_i, rst_ni)
  `OMR_ASSERT(a_slot_closed, slot_open |-> !slot_q, clk_i, rst_ni)
  `OMR_ASSERT(a_no_fetch_in_marker, block_ready_o |-> !marker_q && phase_q < SEND_PHASE, clk_i,
              rst_ni)
  `OMR_ASSERT_KNOWN(a_block_valid_known, block_valid_i, clk_i, rst_ni)

endmodule
