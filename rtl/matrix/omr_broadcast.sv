// Broadcast spine along the periphery edge, from the centre to the foot of every column.
`include "omr_assert.svh"

module omr_broadcast
  import omr_pkg::*;
#(
    parameter int unsigned CORE_COLS = 56,
    parameter int unsigned SPAN = 14,  // columns between edge registers
    parameter int unsigned LATENCY = 2,  // clocks from bcast_i to every column foot
    parameter int unsigned STROBE_LATENCY = BCAST_LATENCY - 1  // clocks from bcast_i to strobe_o
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  bcast_t                 bcast_i,
    output bcast_t [CORE_COLS-1:0] foot_o,    // filtered for its own column
    output logic                   strobe_o,  // bx_strobe as the regions see it
    output logic                   seu_o      // a spine register corrected
);

  localparam int unsigned LEFT_COLS = CORE_COLS / 2;
  localparam int unsigned RIGHT_COLS = CORE_COLS - LEFT_COLS;
  localparam int unsigned COL_HOPS = (RIGHT_COLS + SPAN - 1) / SPAN;
  localparam int unsigned COLUMN_LSB = $clog2(CORE_SIZE);

  `OMR_ASSERT_INIT(a_core_cols, CORE_COLS >= 2 && CORE_COLS <= MAX_CORE_COLS)
  `OMR_ASSERT_INIT(a_span_min, SPAN >= 1)
  `OMR_ASSERT_INIT(a_latency_fits, LATENCY >= COL_HOPS && LATENCY < STROBE_LATENCY)

  // The column mask and the column number stop at the foot.
  function automatic bcast_t foot_fields();
    bcast_t fields;
    fields = '1;
    fields.pixcfg.column_mask = '0;
    fields.pixcfg.read_column[PIX_COL_W-1:COLUMN_LSB] = '0;
    return fields;
  endfunction

  // EDGE STATIONS
  // Side 0 runs left from the centre and side 1 right. Station h serves the
  // columns h*SPAN to h*SPAN+SPAN-1 away from the centre on its side.
  bcast_t [1:0][COL_HOPS-1:0] edge_q;
  logic   [1:0][COL_HOPS-1:0] edge_seu;

  for (genvar side = 0; side < 2; side++) begin : g_side
    localparam int unsigned SIDE_COLS = (side == 0) ? LEFT_COLS : RIGHT_COLS;
    localparam int unsigned SIDE_HOPS = (SIDE_COLS + SPAN - 1) / SPAN;

    for (genvar hop = 0; hop < COL_HOPS; hop++) begin : g_hop
      if (hop < SIDE_HOPS) begin : g_station
        bcast_t edge_d;

        if (hop == 0) begin : g_centre
          assign edge_d = bcast_i;
        end else begin : g_outer
          assign edge_d = edge_q[side][hop-1];
        end

        // The station is kept as its own cell, because the stations at one
        // hop of both sides hold the same setup fields and synthesis would
        // merge them.
        (* keep_hierarchy *)
        omr_bcast_reg u_station (
            .clk_i      (clk_i),
            .rst_ni     (rst_ni),
            .d_i        (edge_d),
            .q_o        (edge_q[side][hop]),
            .corrected_o(edge_seu[side][hop])
        );
      end else begin : g_none
        assign edge_q[side][hop]   = '0;
        assign edge_seu[side][hop] = 1'b0;
      end
    end
  end

  // COLUMN FEET
  logic [CORE_COLS-1:0] column_seu;

  for (genvar column = 0; column < CORE_COLS; column++) begin : g_column
    localparam int unsigned SIDE = (column < LEFT_COLS) ? 0 : 1;
    localparam int unsigned DISTANCE = (SIDE == 0) ? LEFT_COLS - 1 - column : column - LEFT_COLS;
    localparam int unsigned GROUP = DISTANCE / SPAN;
    localparam int unsigned PAD = LATENCY - GROUP - 1;

    // Requests for other columns are dropped here.
    bcast_t view;

    always_comb begin
      view = edge_q[SIDE][GROUP];
      if (view.pixcfg.op == PIXCFG_WRITE && !view.pixcfg.column_mask[column]) begin
        view.pixcfg.op = PIXCFG_NONE;
      end
      if (view.pixcfg.op == PIXCFG_READ &&
          view.pixcfg.read_column[PIX_COL_W-1:COLUMN_LSB] != COL_W'(column)) begin
        view.pixcfg.op = PIXCFG_NONE;
      end
    end

    logic pad_seu;
    logic station_seu;

    // The pad is kept as its own cell, because the pads of one group hold the
    // same setup fields and synthesis would merge them. It clears the column
    // mask and column number itself, so that its registers for them fall away.
    (* keep_hierarchy *)
    omr_bcast_delay #(
        .STAGES (PAD),
        .CARRIED(foot_fields())
    ) u_pad (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .d_i        (view),
        .q_o        (foot_o[column]),
        .corrected_o(pad_seu)
    );

    // A station reports with the first column it serves.
    if (DISTANCE == GROUP * SPAN) begin : g_station_seu
      assign station_seu = edge_seu[SIDE][GROUP];
    end else begin : g_no_station
      assign station_seu = 1'b0;
    end

    assign column_seu[column] = pad_seu || station_seu;
  end

  // STROBE AT THE REGIONS
  logic [STROBE_LATENCY-1:0] strobe_d;
  logic [STROBE_LATENCY-1:0] strobe_q;
  logic                      strobe_seu;

  assign strobe_d = {strobe_q[STROBE_LATENCY-2:0], bcast_i.bx_strobe};

  omr_tmr_reg #(
      .WIDTH(STROBE_LATENCY)
  ) u_strobe (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (strobe_d),
      .q_o        (strobe_q),
      .corrected_o(strobe_seu)
  );

  assign strobe_o = strobe_q[STROBE_LATENCY-1];

  // CORRECTIONS ALONG THE EDGE
  // The strobe chain sits at the centre and reports with the first column right of it.
  logic [CORE_COLS-1:0] column_seu_d;
  logic [CORE_COLS-1:0] column_seu_q;

  always_comb begin
    column_seu_d            = column_seu;
    column_seu_d[LEFT_COLS] = column_seu[LEFT_COLS] || strobe_seu;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      column_seu_q <= '0;
    end else begin
      column_seu_q <= column_seu_d;
    end
  end

  omr_edge_or #(
      .WIDTH    (1),
      .CORE_COLS(CORE_COLS),
      .SPAN     (SPAN)
  ) u_seu_edge (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .column_i(column_seu_q),
      .edge_o  (seu_o)
  );

  // ASSERTIONS
  for (genvar column = 0; column < CORE_COLS; column++) begin : g_check
    `OMR_ASSERT(a_foot_strobe, foot_o[column].bx_strobe == $past(bcast_i.bx_strobe, LATENCY), clk_i,
                rst_ni)
    `OMR_ASSERT(a_foot_flush, foot_o[column].flush == $past(bcast_i.flush, LATENCY), clk_i, rst_ni)
    `OMR_ASSERT(a_foot_trigger, foot_o[column].trig_valid == $past(bcast_i.trig_valid, LATENCY
                ) && foot_o[column].trig_tag == $past(bcast_i.trig_tag, LATENCY), clk_i, rst_ni)
  end

  `OMR_ASSERT_KNOWN(a_strobe_known, strobe_o, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_seu_known, seu_o, clk_i, rst_ni)

endmodule
