// Registered OR of one value per core column, gathered from the centre outwards along the edge.
`include "omr_assert.svh"

module omr_edge_or
  import omr_pkg::*;
#(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned CORE_COLS = 56,
    parameter int unsigned SPAN = 14  // columns between edge registers
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic [CORE_COLS-1:0][WIDTH-1:0] column_i,
    output logic [    WIDTH-1:0]            edge_o     // both sides, one register behind
);

  localparam int unsigned LEFT_COLS = CORE_COLS / 2;
  localparam int unsigned RIGHT_COLS = CORE_COLS - LEFT_COLS;

  `OMR_ASSERT_INIT(a_core_cols, CORE_COLS >= 2 && CORE_COLS <= MAX_CORE_COLS)
  `OMR_ASSERT_INIT(a_span_min, SPAN >= 1)

  typedef logic [WIDTH-1:0] element_t;

  // EDGE STATIONS
  element_t [1:0] side_or;

  for (genvar side = 0; side < 2; side++) begin : g_side
    localparam int unsigned SIDE_COLS = (side == 0) ? LEFT_COLS : RIGHT_COLS;
    localparam int unsigned SIDE_HOPS = (SIDE_COLS + SPAN - 1) / SPAN;

    element_t [SIDE_HOPS-1:0]           station_q;
    element_t [SIDE_HOPS-1:0][SPAN-1:0] member;

    // Member k of station h is the column h*SPAN+k away from the centre.
    for (genvar hop = 0; hop < SIDE_HOPS; hop++) begin : g_hop
      element_t outer;
      element_t station_d;

      for (genvar k = 0; k < SPAN; k++) begin : g_member
        localparam int unsigned DISTANCE = hop * SPAN + k;
        if (DISTANCE >= SIDE_COLS) begin : g_none
          assign member[hop][k] = '0;
        end else if (side == 0) begin : g_left
          assign member[hop][k] = column_i[LEFT_COLS-1-DISTANCE];
        end else begin : g_right
          assign member[hop][k] = column_i[LEFT_COLS+DISTANCE];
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

  assign edge_o = side_or[0] | side_or[1];

  `OMR_ASSERT_KNOWN(a_edge_known, edge_o, clk_i, rst_ni)

endmodule
