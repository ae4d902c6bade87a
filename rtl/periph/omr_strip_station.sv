// Register station of the periphery strip for the reset, flush, correction and loss wires.
`include "omr_assert.svh"

module omr_strip_station
  import omr_pkg::*;
#(
    parameter bit          RESET_STAGE = 1'b1,  // the stations at the centre pass the reset through
    parameter int unsigned FLUSH_WIDTH = 1,     // flush copies of this hop and every hop beyond
    parameter int unsigned COLUMNS     = 1
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    output logic                               rst_no,
    input  logic [FLUSH_WIDTH-1:0]             flush_i,
    output logic [FLUSH_WIDTH-1:0]             flush_o,        // bit 0 serves this hop
    input  logic [    COLUMNS-1:0]             column_seu_i,
    input  logic [    COLUMNS-1:0][LOSS_W-1:0] column_lost_i,
    input  logic                               outer_seu_i,
    input  logic [ LOSS_SUM_W-1:0]             outer_lost_i,
    output logic                               seu_o,
    output logic [ LOSS_SUM_W-1:0]             lost_o
);

  `OMR_ASSERT_INIT(a_flush_width, FLUSH_WIDTH >= 1)
  `OMR_ASSERT_INIT(a_columns, COLUMNS >= 1)

  // RESET FAN-OUT
  logic rst_n;

  if (RESET_STAGE) begin : g_reset_stage
    // The stage is kept as its own cell, because the stations at one hop of
    // both sides have equal inputs and synthesis would merge their stages.
    (* keep_hierarchy *)
    omr_reset_sync #(
        .STAGES(1)
    ) u_reset_stage (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .rst_no(rst_n)
    );
  end else begin : g_reset_through
    assign rst_n = rst_ni;
  end

  assign rst_no = rst_n;

  // FLUSH FAN-OUT
  logic flush_corrected;

  omr_tmr_reg #(
      .WIDTH(FLUSH_WIDTH)
  ) u_flush (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .en_i       (1'b1),
      .d_i        (flush_i),
      .q_o        (flush_o),
      .corrected_o(flush_corrected)
  );

  // GATHERS
  // The partial sum cannot wrap, because LOSS_SUM_W holds the counts of
  // every column of the largest matrix.
  logic                  seu_q;
  logic [LOSS_SUM_W-1:0] lost_d;
  logic [LOSS_SUM_W-1:0] lost_q;

  always_comb begin
    lost_d = outer_lost_i;
    for (int unsigned column = 0; column < COLUMNS; column++) begin
      lost_d += LOSS_SUM_W'(column_lost_i[column]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      seu_q  <= 1'b0;
      lost_q <= '0;
    end else begin
      seu_q  <= (|column_seu_i) || outer_seu_i || flush_corrected;
      lost_q <= lost_d;
    end
  end

  assign seu_o  = seu_q;
  assign lost_o = lost_q;

  // ASSERTIONS
  // A station leaves reset one clock after the station toward the centre.
  if (RESET_STAGE) begin : g_reset_check
    `OMR_ASSERT(a_reset_order, rst_n == $past(rst_ni), clk_i, rst_ni)
  end

  `OMR_ASSERT_KNOWN(a_flush_known, flush_i, clk_i, rst_n)
  `OMR_ASSERT_KNOWN(a_seu_known, seu_o, clk_i, rst_n)
  `OMR_ASSERT_KNOWN(a_lost_known, lost_d, clk_i, rst_n)

endmodule
