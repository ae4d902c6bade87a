// Pipelined OR of the column hit-OR groups and loss bits along the periphery edge.
`include "omr_assert.svh"

module omr_hit_or
  import omr_pkg::*;
#(
    parameter int unsigned CORE_COLS = 56,
    parameter int unsigned SPAN = 14  // columns between edge registers
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        strobe_i,
    input  hit_or_t [    CORE_COLS-1:0] column_hit_or_i,
    output logic    [HIT_OR_GROUPS-1:0] hit_or_o,
    output logic                        lost_o            // one crossing behind hit_or_o
);

  localparam int unsigned LEFT_COLS = CORE_COLS / 2;
  localparam int unsigned RIGHT_COLS = CORE_COLS - LEFT_COLS;
  localparam int unsigned COL_HOPS = (RIGHT_COLS + SPAN - 1) / SPAN;

  // The core registers hold a crossing for eight clocks and the output loads
  // on the next strobe, so the column and edge registers together must stay
  // below PHASES. The column side is checked by the matrix.
  `OMR_ASSERT_INIT(a_core_cols, CORE_COLS >= 2 && CORE_COLS <= MAX_CORE_COLS)
  `OMR_ASSERT_INIT(a_hops_fit, COL_HOPS < PHASES)

  // EDGE STATIONS
  hit_or_t edge_or;

  omr_edge_or #(
      .WIDTH    ($bits(hit_or_t)),
      .CORE_COLS(CORE_COLS),
      .SPAN     (SPAN)
  ) u_edge (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .column_i(column_hit_or_i),
      .edge_o  (edge_or)
  );

  // OUTPUT, ONE CROSSING PER VALUE
  hit_or_t hit_or_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_or_q <= '0;
    end else if (strobe_i) begin
      hit_or_q <= edge_or;
    end
  end

  assign hit_or_o = hit_or_q.group;
  assign lost_o   = hit_or_q.lost;

  `OMR_ASSERT(a_hold_crossing, !strobe_i |=> $stable(hit_or_o), clk_i, rst_ni)
  `OMR_ASSERT(a_lost_held, !strobe_i |=> $stable(lost_o), clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_hit_or_known, hit_or_o, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_lost_known, lost_o, clk_i, rst_ni)

endmodule
