// Pipelined OR of the column hit-OR groups along the periphery edge.
`include "omr_assert.svh"

module omr_hit_or
  import omr_pkg::*;
#(
    parameter int unsigned CORE_COLS = 56,
    parameter int unsigned SPAN = 12  // columns between edge registers
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        strobe_i,
    input  logic [    CORE_COLS-1:0][HIT_OR_GROUPS-1:0] column_hit_or_i,
    output logic [HIT_OR_GROUPS-1:0]                    hit_or_o
);

  localparam int unsigned LEFT_COLS = CORE_COLS / 2;
  localparam int unsigned RIGHT_COLS = CORE_COLS - LEFT_COLS;
  localparam int unsigned COL_HOPS = (RIGHT_COLS + SPAN - 1) / SPAN;

  // The core registers hold a crossing for eight clocks and the output loads
  // on the next strobe, so the column and edge registers together must stay
  // below PHASES. The column side is checked by the matrix.
  `OMR_ASSERT_INIT(a_core_cols, CORE_COLS >= 2 && CORE_COLS <= MAX_CORE_COLS)
  `OMR_ASSERT_INIT(a_hops_fit, COL_HOPS < PHASES)

  typedef logic [HIT_OR_GROUPS-1:0] groups_t;

  // EDGE STATIONS
  groups_t [1:0] side_or;

  for (genvar side = 0; side < 2; side++) begin : g_side
    localparam int unsigned SIDE_COLS = (side == 0) ? LEFT_COLS : RIGHT_COLS;
    localparam int unsigned SIDE_HOPS = (SIDE_COLS + SPAN - 1) / SPAN;

    groups_t [SIDE_HOPS-1:0]           station_q;
    groups_t [SIDE_HOPS-1:0][SPAN-1:0] member;

    // Member k of station h is the column h*SPAN+k away from the centre.
    for (genvar hop = 0; hop < SIDE_HOPS; hop++) begin : g_hop
      groups_t outer;
      groups_t station_d;

      for (genvar k = 0; k < SPAN; k++) begin : g_member
        localparam int unsigned DISTANCE = hop * SPAN + k;
        if (DISTANCE >= SIDE_COLS) begin : g_none
          assign member[hop][k] = '0;
        end else if (side == 0) begin : g_left
          assign member[hop][k] = column_hit_or_i[LEFT_COLS-1-DISTANCE];
        end else begin : g_right
          assign member[hop][k] = column_hit_or_i[LEFT_COLS+DISTANCE];
        end
      end

      if (hop + 1 < SIDE_HOPS) begin : g_inner
        assign outer = station_q[hop+1];
      end else begin : g_outermost
        assign outer = '0;
      end

      always_comb begin
        station_d = outer;
        for (int k = 0; k < SPAN; k++) begin
          station_d = station_d | member[hop][k];
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          station_q[hop] <= '0;
        end else begin
          station_q[hop] <= station_d;
        end
      end
    end

    assign side_or[side] = station_q[0];
  end

  // OUTPUT, ONE CROSSING PER VALUE
  groups_t hit_or_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_or_q <= '0;
    end else if (strobe_i) begin
      hit_or_q <= side_or[0] | side_or[1];
    end
  end

  assign hit_or_o = hit_or_q;

  `OMR_ASSERT(a_hold_crossing, !strobe_i |=> $stable(hit_or_o), clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_hit_or_known, hit_or_o, clk_i, rst_ni)

endmodule
