// Core column: spine, column head, cores from row 0 to the periphery end, and the return paths.
`include "omr_assert.svh"

module omr_column
  import omr_pkg::*;
#(
    parameter int unsigned CORE_ROWS = 48,
    parameter int unsigned BUFFER_DEPTH = 8,
    parameter int unsigned NUM_TAGS = 32,
    parameter int unsigned SPAN = 14,  // core rows between spine registers
    localparam int unsigned PIXEL_ROWS = CORE_ROWS * CORE_SIZE
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  bcast_t                                        bcast_i,          // column foot
    input  logic          [PIXEL_ROWS-1:0][CORE_SIZE-1:0] discriminator_i,
    output pixel_analog_t [PIXEL_ROWS-1:0][CORE_SIZE-1:0] pixel_analog_o,
    output hit_or_t                                       hit_or_o,
    output logic                                          col_valid_o,
    output col_word_t                                     col_word_o,
    input  logic                                          col_ready_i,
    output logic          [    LOSS_W-1:0]                col_lost_o,
    output pixcfg_rsp_t                                   pixcfg_rsp_o,
    output logic                                          seu_o
);

  // Segment s holds the SPAN core rows starting s*SPAN rows above the
  // periphery end. Every segment sees the spine ROW_HOPS clocks after the foot.
  localparam int unsigned ROW_HOPS = (CORE_ROWS + SPAN - 1) / SPAN;

  `OMR_ASSERT_INIT(a_core_rows, CORE_ROWS >= 1 && CORE_ROWS <= MAX_CORE_ROWS)
  `OMR_ASSERT_INIT(a_span_min, SPAN >= 1)

  // RESET DISTRIBUTION STAGE
  // The stage is kept as its own cell, because the stages of all columns take
  // the same reset and a flat synthesis of the matrix would merge them.
  logic rst_n;

  (* keep_hierarchy *)
  omr_reset_sync #(
      .STAGES(1)
  ) u_reset_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // SPINE
  // Stations and delay registers report into the return register of their own segment.
  bcast_t [ROW_HOPS-1:0] station_q;
  bcast_t [ROW_HOPS-1:0] tap;
  logic   [ROW_HOPS-1:0] spine_seu;

  for (genvar segment = 0; segment < ROW_HOPS; segment++) begin : g_segment
    localparam int unsigned DELAY = ROW_HOPS - 1 - segment;

    bcast_t station_d;
    logic   station_seu;
    logic   delay_seu;

    if (segment == 0) begin : g_foot
      assign station_d = bcast_i;
    end else begin : g_above
      assign station_d = station_q[segment-1];
    end

    omr_bcast_reg u_station (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .d_i        (station_d),
        .q_o        (station_q[segment]),
        .corrected_o(station_seu)
    );

    // Segments nearer the periphery wait for the topmost one. Each line is
    // kept as its own cell, because its first stage takes the same station
    // output as the station above and synthesis would merge the two.
    (* keep_hierarchy *)
    omr_bcast_delay #(
        .STAGES(DELAY)
    ) u_delay (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .d_i        (station_q[segment]),
        .q_o        (tap[segment]),
        .corrected_o(delay_seu)
    );

    assign spine_seu[segment] = station_seu || delay_seu;
  end

  // COLUMN HEAD
  logic      head_valid;
  col_word_t head_word;
  logic      head_ready;
  logic      head_seu;

  omr_column_head #(
      .NUM_TAGS(NUM_TAGS)
  ) u_head (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .trig_valid_i (tap[ROW_HOPS-1].trig_valid),
      .trig_tag_i   (tap[ROW_HOPS-1].trig_tag),
      .flush_i      (tap[ROW_HOPS-1].flush),
      .token_valid_o(head_valid),
      .token_word_o (head_word),
      .token_ready_i(head_ready),
      .seu_o        (head_seu)
  );

  // CORES
  typedef struct packed {
    pixcfg_rsp_t rsp;
    logic        seu;
  } return_t;

  logic      [ CORE_ROWS:0]             bus_valid;  // index r enters core row r
  col_word_t [ CORE_ROWS:0]             bus_word;
  logic      [ CORE_ROWS:0]             bus_ready;
  logic      [ CORE_ROWS:0][LOSS_W-1:0] lost;
  hit_or_t   [ROW_HOPS-1:0][  SPAN-1:0] member_hit_or;
  return_t   [ROW_HOPS-1:0][  SPAN-1:0] member_return;

  assign bus_valid[0] = head_valid;
  assign bus_word[0]  = head_word;
  assign head_ready   = bus_ready[0];
  assign lost[0]      = '0;

  for (genvar row = 0; row < CORE_ROWS; row++) begin : g_core
    localparam int unsigned SEGMENT = (CORE_ROWS - 1 - row) / SPAN;
    localparam int unsigned MEMBER = (CORE_ROWS - 1 - row) % SPAN;

    omr_core #(
        .BUFFER_DEPTH(BUFFER_DEPTH)
    ) u_core (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .core_row_i     (ROW_W'(row)),
        .bcast_i        (tap[SEGMENT]),
        .discriminator_i(discriminator_i[row*CORE_SIZE+:CORE_SIZE]),
        .pixel_analog_o (pixel_analog_o[row*CORE_SIZE+:CORE_SIZE]),
        .hit_or_o       (member_hit_or[SEGMENT][MEMBER]),
        .up_valid_i     (bus_valid[row]),
        .up_word_i      (bus_word[row]),
        .up_ready_o     (bus_ready[row]),
        .down_valid_o   (bus_valid[row+1]),
        .down_word_o    (bus_word[row+1]),
        .down_ready_i   (bus_ready[row+1]),
        .lost_i         (lost[row]),
        .lost_o         (lost[row+1]),
        .pixcfg_rsp_o   (member_return[SEGMENT][MEMBER].rsp),
        .seu_o          (member_return[SEGMENT][MEMBER].seu)
    );
  end

  // The last segment is short when SPAN does not divide CORE_ROWS.
  for (genvar member = CORE_ROWS - (ROW_HOPS - 1) * SPAN; member < SPAN; member++) begin : g_empty
    assign member_hit_or[ROW_HOPS-1][member] = '0;
    assign member_return[ROW_HOPS-1][member] = '0;
  end

  assign col_valid_o = bus_valid[CORE_ROWS];
  assign col_word_o = bus_word[CORE_ROWS];
  assign bus_ready[CORE_ROWS] = col_ready_i;
  assign col_lost_o = lost[CORE_ROWS];

  // RETURN PATHS
  // One register per segment, merged by OR towards the periphery. At most one
  // core answers a read. Corrections that meet on one clock count once.
  logic                   head_seu_q;
  hit_or_t [ROW_HOPS-1:0] hit_or_q;
  return_t [ROW_HOPS-1:0] return_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      head_seu_q <= 1'b0;
    end else begin
      head_seu_q <= head_seu;
    end
  end

  for (genvar segment = 0; segment < ROW_HOPS; segment++) begin : g_return
    hit_or_t above_hit_or;
    return_t above_return;
    hit_or_t hit_or_d;
    return_t return_d;

    if (segment + 1 < ROW_HOPS) begin : g_above
      assign above_hit_or = hit_or_q[segment+1];
      assign above_return = return_q[segment+1];
    end else begin : g_top
      assign above_hit_or = '0;
      assign above_return = '{rsp: '0, seu: head_seu_q};
    end

    always_comb begin
      hit_or_d = above_hit_or;
      return_d = above_return;
      for (int member = 0; member < SPAN; member++) begin
        hit_or_d = hit_or_d | member_hit_or[segment][member];
        return_d = return_d | member_return[segment][member];
      end
      return_d.seu = return_d.seu || spine_seu[segment];
    end

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        hit_or_q[segment] <= '0;
        return_q[segment] <= '0;
      end else begin
        hit_or_q[segment] <= hit_or_d;
        return_q[segment] <= return_d;
      end
    end
  end

  assign hit_or_o = hit_or_q[0];
  assign pixcfg_rsp_o = return_q[0].rsp;
  assign seu_o = return_q[0].seu;

  // ASSERTIONS
  logic [CORE_ROWS-1:0] answering;

  for (genvar row = 0; row < CORE_ROWS; row++) begin : g_answering
    assign answering[row] = member_return[(CORE_ROWS-1-row)/SPAN][(CORE_ROWS-1-row)%SPAN].rsp.valid;
  end

  `OMR_ASSERT(a_one_answer, $onehot0(answering), clk_i, rst_n)
  // Every core and the head act on a flush one clock after it leaves the tap.
  `OMR_ASSERT(a_col_stable, col_valid_o && !col_ready_i && !$past(tap[0].flush)
                            |=> col_valid_o && $stable(col_word_o), clk_i, rst_n)
  `OMR_ASSERT(a_tap_strobe, tap[0].bx_strobe == $past(bcast_i.bx_strobe, ROW_HOPS), clk_i, rst_ni)
  `OMR_ASSERT(a_tap_flush, tap[0].flush == $past(bcast_i.flush, ROW_HOPS)
              && tap[ROW_HOPS-1].flush == tap[0].flush, clk_i, rst_ni)
  `OMR_ASSERT(a_flush_empties, $past(bcast_i.flush, ROW_HOPS + 2) |-> !col_valid_o, clk_i, rst_n)
  `OMR_ASSERT_KNOWN(a_col_valid_known, col_valid_o, clk_i, rst_n)

endmodule
