// Pixel matrix: edge spine, core columns, hit-OR with the loss bit and the configuration return.
`include "omr_assert.svh"

module omr_matrix
  import omr_pkg::*;
#(
    parameter int unsigned CORE_ROWS = 48,
    parameter int unsigned CORE_COLS = 56,
    parameter int unsigned BUFFER_DEPTH = 8,
    parameter int unsigned NUM_TAGS = 32,
    localparam int unsigned PIXEL_ROWS = CORE_ROWS * CORE_SIZE,
    localparam int unsigned PIXEL_COLS = CORE_COLS * CORE_SIZE
) (
    input logic clk_i,
    input logic rst_ni,
    input bcast_t bcast_i,
    input logic [PIXEL_ROWS-1:0][PIXEL_COLS-1:0] discriminator_i,
    output pixel_analog_t [PIXEL_ROWS-1:0][PIXEL_COLS-1:0] pixel_analog_o,
    output logic [HIT_OR_GROUPS-1:0] hit_or_o,
    output logic [CORE_COLS-1:0] col_valid_o,
    output col_word_t [CORE_COLS-1:0] col_word_o,
    input logic [CORE_COLS-1:0] col_ready_i,
    output logic [CORE_COLS-1:0][LOSS_W-1:0] col_lost_o,
    output logic lost_o,  // loss bit of crossing n during crossing n + LOSS_DELAY
    output pixcfg_rsp_t pixcfg_rsp_o,
    output logic seu_o  // triplicated state corrected
);

  // The periphery's output register is the first stage of the broadcast
  // latency, so the matrix has one clock less from bcast_i.
  localparam int unsigned LATENCY = BCAST_LATENCY - 1;

  // Smallest register spacing, in cores, at which the edge and column hops
  // fit in the matrix latency, less the register in every core.
  function automatic int unsigned spine_span(int unsigned rows, int unsigned cols);
    for (int unsigned span = 1; span < rows + cols; span++) begin
      if ((cols - cols / 2 + span - 1) / span + (rows + span - 1) / span < LATENCY) begin
        return span;
      end
    end
    return rows + cols;
  endfunction

  localparam int unsigned SPAN = spine_span(CORE_ROWS, CORE_COLS);
  localparam int unsigned ROW_HOPS = (CORE_ROWS + SPAN - 1) / SPAN;
  localparam int unsigned EDGE_LATENCY = LATENCY - 1 - ROW_HOPS;
  localparam int unsigned LEFT_COLS = CORE_COLS / 2;
  localparam int unsigned RIGHT_COLS = CORE_COLS - LEFT_COLS;

  `OMR_ASSERT_INIT(a_core_rows, CORE_ROWS >= 1 && CORE_ROWS <= MAX_CORE_ROWS)
  `OMR_ASSERT_INIT(a_core_cols, CORE_COLS >= 2 && CORE_COLS <= MAX_CORE_COLS)
  `OMR_ASSERT_INIT(a_reset_stages, RESET_STAGES == 4)
  `OMR_ASSERT_INIT(a_hit_or_budget, BCAST_LATENCY <= PHASES)

  // RESET DISTRIBUTION
  // Column and core add one stage each, so every core and column head leaves
  // reset RESET_STAGES clocks after rst_ni, on the same edge as the periphery.
  logic rst_n;

  omr_reset_sync #(
      .STAGES(RESET_STAGES - 2)
  ) u_reset_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // EDGE SPINE
  bcast_t [CORE_COLS-1:0] foot;
  logic                   strobe;
  logic                   spine_seu;

  omr_broadcast #(
      .CORE_COLS     (CORE_COLS),
      .SPAN          (SPAN),
      .LATENCY       (EDGE_LATENCY),
      .STROBE_LATENCY(LATENCY)
  ) u_broadcast (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .bcast_i (bcast_i),
      .foot_o  (foot),
      .strobe_o(strobe),
      .seu_o   (spine_seu)
  );

  // COLUMNS
  typedef struct packed {
    pixcfg_rsp_t rsp;
    logic        seu;
  } return_t;

  hit_or_t [CORE_COLS-1:0] column_hit_or;
  return_t [CORE_COLS-1:0] column_return;

  for (genvar column = 0; column < CORE_COLS; column++) begin : g_column
    logic          [PIXEL_ROWS-1:0][CORE_SIZE-1:0] discriminator;
    pixel_analog_t [PIXEL_ROWS-1:0][CORE_SIZE-1:0] pixel_analog;

    for (genvar row = 0; row < PIXEL_ROWS; row++) begin : g_row
      assign discriminator[row] = discriminator_i[row][column*CORE_SIZE+:CORE_SIZE];
      assign pixel_analog_o[row][column*CORE_SIZE+:CORE_SIZE] = pixel_analog[row];
    end

    omr_column #(
        .CORE_ROWS   (CORE_ROWS),
        .BUFFER_DEPTH(BUFFER_DEPTH),
        .NUM_TAGS    (NUM_TAGS),
        .SPAN        (SPAN)
    ) u_column (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .bcast_i        (foot[column]),
        .discriminator_i(discriminator),
        .pixel_analog_o (pixel_analog),
        .hit_or_o       (column_hit_or[column]),
        .col_valid_o    (col_valid_o[column]),
        .col_word_o     (col_word_o[column]),
        .col_ready_i    (col_ready_i[column]),
        .col_lost_o     (col_lost_o[column]),
        .pixcfg_rsp_o   (column_return[column].rsp),
        .seu_o          (column_return[column].seu)
    );
  end

  // HIT-OR ALONG THE EDGE
  omr_hit_or #(
      .CORE_COLS(CORE_COLS),
      .SPAN     (SPAN)
  ) u_hit_or (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .strobe_i       (strobe),
      .column_hit_or_i(column_hit_or),
      .hit_or_o       (hit_or_o),
      .lost_o         (lost_o)
  );

  // CONFIGURATION RETURN ALONG THE EDGE
  // The spine reports its corrections through its own edge OR, which meets
  // the column returns in the last register.
  return_t edge_return;
  return_t return_q;

  omr_edge_or #(
      .WIDTH    ($bits(return_t)),
      .CORE_COLS(CORE_COLS),
      .SPAN     (SPAN)
  ) u_return_edge (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .column_i(column_return),
      .edge_o  (edge_return)
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      return_q <= '0;
    end else begin
      return_q <= '{rsp: edge_return.rsp, seu: edge_return.seu || spine_seu};
    end
  end

  assign pixcfg_rsp_o = return_q.rsp;
  assign seu_o = return_q.seu;

  // ASSERTIONS
  logic [CORE_COLS-1:0] answering;

  for (genvar column = 0; column < CORE_COLS; column++) begin : g_answering
    assign answering[column] = column_return[column].rsp.valid;
  end

  `OMR_ASSERT_INIT(a_edge_fits, EDGE_LATENCY >= (RIGHT_COLS + SPAN - 1) / SPAN)
  `OMR_ASSERT(a_one_answer, $onehot0(answering), clk_i, rst_n)
  `OMR_ASSERT(a_flush_empties, $past(bcast_i.flush, LATENCY + 1) |-> col_valid_o == '0, clk_i,
              rst_n)
  `OMR_ASSERT_KNOWN(a_rsp_valid_known, pixcfg_rsp_o.valid, clk_i, rst_n)

endmodule
