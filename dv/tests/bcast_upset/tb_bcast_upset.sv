// Upsets in the broadcast spine, a core broadcast register and a column head flush register.
`timescale 1ns / 1ps

module tb_bcast_upset;
  import omr_pkg::*;

  localparam int unsigned CORE_COLS = 11;
  localparam int unsigned SPAN = 2;
  localparam int unsigned LATENCY = 3;  // the outermost group has no pad register
  localparam int unsigned CORE_COLUMN = 3;  // foot that feeds the core and the column head
  localparam int unsigned RESET_CLOCKS = 10;
  localparam int unsigned START_CLOCK = RESET_CLOCKS + 6;
  localparam int unsigned DOUBLE_GAP = LATENCY + 8;  // clocks between double upsets
  localparam int unsigned OP_GAP = 4;  // clocks between pixel configuration requests
  localparam int unsigned REQUEST_ROWS = 2 * CORE_SIZE;  // pixel rows that requests address
  localparam int unsigned REQUEST_COLUMNS = CORE_COLS * CORE_SIZE;
  localparam longint CYCLE_LIMIT = 5_000_000;

  // GEOMETRY
  // Stations every SPAN columns from the centre, then pad registers so that
  // every foot sees the broadcast LATENCY clocks after the input.
  localparam int unsigned LEFT_COLS = CORE_COLS / 2;
  localparam int unsigned RIGHT_COLS = CORE_COLS - LEFT_COLS;
  localparam int unsigned COL_HOPS = (RIGHT_COLS + SPAN - 1) / SPAN;
  localparam int unsigned PAD_BASE = 2 * COL_HOPS;
  localparam int unsigned CORE_SITE = PAD_BASE + CORE_COLS * LATENCY;
  localparam int unsigned HEAD_SITE = CORE_SITE + 1;
  localparam int unsigned STROBE_SITE = HEAD_SITE + 1;
  localparam int unsigned SITES = STROBE_SITE + 1;

  function automatic int unsigned group_of(int unsigned column);
    int unsigned distance;
    distance = (column < LEFT_COLS) ? LEFT_COLS - 1 - column : column - LEFT_COLS;
    return distance / SPAN;
  endfunction

  `include "upset_bench.svh"

  // DESIGN UNDER TEST
  bcast_t        [CORE_COLS-1:0]                foot;
  logic                                         strobe;
  logic                                         spine_seu;
  pixel_analog_t [CORE_SIZE-1:0][CORE_SIZE-1:0] pixel_analog;
  hit_or_t                                      hit_or;
  logic                                         up_ready;
  logic                                         down_valid;
  col_word_t                                    down_word;
  logic          [   LOSS_W-1:0]                lost_out;
  pixcfg_rsp_t                                  pixcfg_rsp;
  logic                                         core_seu;
  logic                                         token_valid;
  col_word_t                                    token_word;
  logic                                         head_seu;

  omr_broadcast #(
      .CORE_COLS(CORE_COLS),
      .SPAN     (SPAN),
      .LATENCY  (LATENCY)
  ) u_spine (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .bcast_i (bcast),
      .foot_o  (foot),
      .strobe_o(strobe),
      .seu_o   (spine_seu)
  );

  omr_core u_core (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .core_row_i     ('0),
      .bcast_i        (foot[CORE_COLUMN]),
      .discriminator_i('0),
      .pixel_analog_o (pixel_analog),
      .hit_or_o       (hit_or),
      .up_valid_i     (1'b0),
      .up_word_i      ('0),
      .up_ready_o     (up_ready),
      .down_valid_o   (down_valid),
      .down_word_o    (down_word),
      .down_ready_i   (1'b1),
      .lost_i         ('0),
      .lost_o         (lost_out),
      .pixcfg_rsp_o   (pixcfg_rsp),
      .seu_o          (core_seu)
  );

  omr_column_head u_head (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .trig_valid_i (foot[CORE_COLUMN].trig_valid),
      .trig_tag_i   (foot[CORE_COLUMN].trig_tag),
      .flush_i      (foot[CORE_COLUMN].flush),
      .token_valid_o(token_valid),
      .token_word_o (token_word),
      .token_ready_i(1'b1),
      .seu_o        (head_seu)
  );

  // UPSET HOOKS
  // A spine register reports through its edge station and the edge OR, a
  // core register one clock after the flip and the head flush at once.
  for (genvar side = 0; side < 2; side++) begin : g_station_hook
    localparam int unsigned SIDE_COLS = (side == 0) ? LEFT_COLS : RIGHT_COLS;
    for (genvar hop = 0; hop < (SIDE_COLS + SPAN - 1) / SPAN; hop++) begin : g_hop
      `UPSET_HOOK(side * COL_HOPS + hop,
                  u_spine.g_side[side].g_hop[hop].g_station.u_station.u_timing, 2 + hop, $sformatf(
                  "station %0d of side %0d", hop, side))
    end
  end

  for (genvar column = 0; column < CORE_COLS; column++) begin : g_pad_hook
    localparam int unsigned GROUP = group_of(column);
    for (genvar stage = 0; stage < LATENCY - GROUP - 1; stage++) begin : g_stage
      `UPSET_HOOK(PAD_BASE + column * LATENCY + stage,
                  u_spine.g_column[column].u_pad.g_stage[stage].u_stage.u_timing, 2 + GROUP,
                  $sformatf("pad %0d of column %0d", stage, column))
    end
  end

  `UPSET_HOOK(CORE_SITE, u_core.u_bcast.u_timing, 1, "core broadcast register")
  `UPSET_HOOK(HEAD_SITE, u_head.u_flush, 0, "column head flush")
  `UPSET_HOOK(STROBE_SITE, u_spine.u_strobe, 2, "strobe chain at the centre")

  `undef UPSET_HOOK

  // CHECKS
  // Writes reach the core columns in the column mask, and a read only the
  // core column of its pixel column.
  function automatic pixcfg_op_e op_at(bcast_t sent_bcast, int unsigned column);
    if (sent_bcast.pixcfg.op == PIXCFG_WRITE && sent_bcast.pixcfg.column_mask[column]) begin
      return PIXCFG_WRITE;
    end
    if (sent_bcast.pixcfg.op == PIXCFG_READ &&
        sent_bcast.pixcfg.read_column / CORE_SIZE == column) begin
      return PIXCFG_READ;
    end
    return PIXCFG_NONE;
  endfunction

  // The column selection past the filter is not checked.
  function automatic void compare_bcast(bcast_t seen, bcast_t sent_bcast, int unsigned column,
                                        string where);
    compare(
        seen.bx_strobe == sent_bcast.bx_strobe && seen.bx_stamp == sent_bcast.bx_stamp &&
                seen.sample_strobe == sent_bcast.sample_strobe &&
                seen.expire_valid == sent_bcast.expire_valid &&
                seen.expire_stamp == sent_bcast.expire_stamp &&
                seen.trig_valid == sent_bcast.trig_valid &&
                seen.trig_stamp == sent_bcast.trig_stamp &&
                seen.trig_tag == sent_bcast.trig_tag && seen.flush == sent_bcast.flush,
        $sformatf(
        "%s: timing fields %h, expected %h",
        where,
        {
          seen.bx_strobe,
          seen.bx_stamp,
          seen.sample_strobe,
          seen.expire_valid,
          seen.expire_stamp,
          seen.trig_valid,
          seen.trig_stamp,
          seen.trig_tag,
          seen.flush
        },
        {
          sent_bcast.bx_strobe,
          sent_bcast.bx_stamp,
          sent_bcast.sample_strobe,
          sent_bcast.expire_valid,
          sent_bcast.expire_stamp,
          sent_bcast.trig_valid,
          sent_bcast.trig_stamp,
          sent_bcast.trig_tag,
          sent_bcast.flush
        }
        ));
    compare(
        seen.tot_limit == sent_bcast.tot_limit && seen.tw_enable == sent_bcast.tw_enable &&
                seen.tw_threshold == sent_bcast.tw_threshold,
        $sformatf("%s: time-walk or ToT setup differs", where));
    compare(seen.pixcfg.op == op_at(sent_bcast, column
            ) && seen.pixcfg.pixel_mask == sent_bcast.pixcfg.pixel_mask &&
                seen.pixcfg.row == sent_bcast.pixcfg.row && seen.pixcfg.read_column[$clog2(
            CORE_SIZE)-1:0] == sent_bcast.pixcfg.read_column[$clog2(CORE_SIZE
            )-1:0] && seen.pixcfg.field_mask == sent_bcast.pixcfg.field_mask &&
                seen.pixcfg.data == sent_bcast.pixcfg.data,
            $sformatf("%s: pixel configuration request differs", where));
  endfunction

  // Correction pulses expected on each clock, by source.
  bit spine_due[longint];
  bit core_due [longint];
  bit head_due [longint];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int column = 0; column < CORE_COLS; column++) begin
        compare_bcast(foot[column], sent_before(LATENCY), column, $sformatf("foot %0d", column));
      end
      compare_bcast(u_core.bcast_q, sent_before(LATENCY + 1), CORE_COLUMN, "core register");
      compare(u_head.flush_q == sent_before(LATENCY + 1).flush, "column head flush register");
      compare(strobe == sent_before(BCAST_LATENCY).bx_strobe, "strobe at the regions");
      check(!$isunknown({spine_seu, core_seu, head_seu}), "correction flag unknown");

      check(spine_seu == spine_due.exists(cycle), $sformatf(
            "spine correction %0b, expected %0b", spine_seu, spine_due.exists(cycle)));
      check(core_seu == core_due.exists(cycle), $sformatf(
            "core correction %0b, expected %0b", core_seu, core_due.exists(cycle)));
      check(head_seu == head_due.exists(cycle), $sformatf(
            "head correction %0b, expected %0b", head_seu, head_due.exists(cycle)));
      spine_due.delete(cycle);
      core_due.delete(cycle);
      head_due.delete(cycle);
    end
  end

  // UPSETS
  task automatic flip(int unsigned site, bit twice);
    longint due;
    upset(site, twice);
    due = cycle + site_delay[site];
    if (site == CORE_SITE) core_due[due] = 1'b1;
    else if (site == HEAD_SITE) head_due[due] = 1'b1;
    else spine_due[due] = 1'b1;
  endtask

  initial begin
    run_single_upsets();
    run_double_upsets();
    report();
    $finish;
  end

endmodule
