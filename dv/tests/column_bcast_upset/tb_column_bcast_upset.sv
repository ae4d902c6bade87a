// Upsets in the broadcast registers of a core column: spine stations, delay stages, cores and head.
`timescale 1ns / 1ps

module tb_column_bcast_upset;
  import omr_pkg::*;

  parameter int unsigned CORE_ROWS = 5;
  parameter int unsigned SPAN = 2;
  parameter int unsigned NUM_TAGS = 32;

  localparam int unsigned ROW_HOPS = (CORE_ROWS + SPAN - 1) / SPAN;
  localparam int unsigned PIXEL_ROWS = CORE_ROWS * CORE_SIZE;
  localparam int unsigned RESET_CLOCKS = 10;
  localparam int unsigned START_CLOCK = RESET_CLOCKS + 6;
  localparam int unsigned DOUBLE_GAP = ROW_HOPS + 8;  // clocks between double upsets
  localparam int unsigned OP_GAP = 4;  // clocks between pixel configuration requests
  localparam int unsigned REQUEST_ROWS = PIXEL_ROWS;  // pixel rows that requests address
  localparam int unsigned REQUEST_COLUMNS = CORE_SIZE;
  localparam longint CYCLE_LIMIT = 5_000_000;

  // SITES
  // Segment s owns ROW_HOPS slots from s * ROW_HOPS: its station, then its
  // delay stages from the station upwards. Cores and the head follow.
  localparam int unsigned CORE_BASE = ROW_HOPS * ROW_HOPS;
  localparam int unsigned HEAD_FLUSH_SITE = CORE_BASE + CORE_ROWS;
  localparam int unsigned HEAD_TRIGGER_SITE = HEAD_FLUSH_SITE + 1;
  localparam int unsigned SITES = HEAD_TRIGGER_SITE + 1;

  function automatic int unsigned segment_of(int unsigned row);
    return (CORE_ROWS - 1 - row) / SPAN;
  endfunction

  `include "upset_bench.svh"

  // DESIGN UNDER TEST
  logic          [PIXEL_ROWS-1:0][CORE_SIZE-1:0] discriminator = '0;
  pixel_analog_t [PIXEL_ROWS-1:0][CORE_SIZE-1:0] pixel_analog;
  hit_or_t                                       hit_or;
  logic                                          col_valid;
  col_word_t                                     col_word;
  logic          [    LOSS_W-1:0]                col_lost;
  pixcfg_rsp_t                                   pixcfg_rsp;
  logic                                          seu;

  omr_column #(
      .CORE_ROWS(CORE_ROWS),
      .NUM_TAGS (NUM_TAGS),
      .SPAN     (SPAN)
  ) u_column (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .bcast_i        (bcast),
      .discriminator_i(discriminator),
      .pixel_analog_o (pixel_analog),
      .hit_or_o       (hit_or),
      .col_valid_o    (col_valid),
      .col_word_o     (col_word),
      .col_ready_i    (1'b1),
      .col_lost_o     (col_lost),
      .pixcfg_rsp_o   (pixcfg_rsp),
      .seu_o          (seu)
  );

  // UPSET HOOKS
  int unsigned alone_count[SITES];  // seu_o pulses owed to this site only

  // A spine register reports through the return register of its own segment,
  // and a core or the head through one register of its own first.
  for (genvar segment = 0; segment < ROW_HOPS; segment++) begin : g_spine_hook
    localparam int unsigned DELAY = ROW_HOPS - 1 - segment;

    `UPSET_HOOK(segment * ROW_HOPS, u_column.g_segment[segment].u_station.u_timing, 1 + segment,
                $sformatf("station of segment %0d", segment))

    for (genvar stage = 0; stage < DELAY; stage++) begin : g_stage
      `UPSET_HOOK(segment * ROW_HOPS + 1 + stage,
                  u_column.g_segment[segment].u_delay.g_stage[stage].u_stage.u_timing, 1 + segment,
                  $sformatf("delay %0d of segment %0d", stage, segment))
    end
  end

  for (genvar row = 0; row < CORE_ROWS; row++) begin : g_core_hook
    `UPSET_HOOK(CORE_BASE + row, u_column.g_core[row].u_core.u_bcast.u_timing, 2 + segment_of(row),
                $sformatf("broadcast register of core %0d", row))
  end

  `UPSET_HOOK(HEAD_FLUSH_SITE, u_column.u_head.u_flush, 1 + ROW_HOPS, "column head flush")
  `UPSET_HOOK(HEAD_TRIGGER_SITE, u_column.u_head.u_trigger, 1 + ROW_HOPS, "column head trigger")

  `undef UPSET_HOOK

  // CHECKS
  // Every core sees the foot input at its spine tap ROW_HOPS clocks later,
  // and in its own register one clock after that.
  function automatic void compare_bcast(bcast_t seen, bcast_t expected, string where);
    compare(seen == expected, $sformatf("%s: %h, expected %h", where, seen, expected));
  endfunction

  // Correction pulses expected on each clock, with the site of the last one
  // booked there.
  int unsigned due_count[longint];
  int unsigned due_site [longint];

  bcast_t      tap_seen [CORE_ROWS];
  bcast_t      core_seen[CORE_ROWS];

  for (genvar row = 0; row < CORE_ROWS; row++) begin : g_probe
    assign tap_seen[row]  = u_column.g_core[row].u_core.bcast_i;
    assign core_seen[row] = u_column.g_core[row].u_core.bcast_q;
  end

  always @(posedge clk) begin
    if (rst_n && cycle >= START_CLOCK) begin
      bcast_t at_tap;
      bcast_t at_register;
      bit     expected_seu;

      at_tap = sent_before(ROW_HOPS);
      at_register = sent_before(ROW_HOPS + 1);
      for (int row = 0; row < CORE_ROWS; row++) begin
        compare_bcast(tap_seen[row], at_tap, $sformatf("tap of core %0d", row));
        compare_bcast(core_seen[row], at_register, $sformatf("register of core %0d", row));
      end
      compare(u_column.u_head.flush_q == at_register.flush, "column head flush register");
      compare(
          u_column.u_head.trig_valid_q == at_register.trig_valid &&
                  u_column.u_head.trig_tag_q == at_register.trig_tag,
          "column head trigger register");

      expected_seu = due_count.exists(cycle);
      check(!$isunknown(seu), "correction flag unknown");
      check(seu == expected_seu, $sformatf("column correction %0b, expected %0b", seu, expected_seu
            ));
      if (seu && expected_seu && due_count[cycle] == 1) alone_count[due_site[cycle]]++;
      due_count.delete(cycle);
      due_site.delete(cycle);
    end
  end

  // UPSETS
  task automatic flip(int unsigned site, bit twice);
    longint due;
    upset(site, twice);
    due = cycle + site_delay[site];
    if (due_count.exists(due)) due_count[due]++;
    else due_count[due] = 1;
    due_site[due] = site;
  endtask

  initial begin
    foreach (alone_count[site]) alone_count[site] = 0;
    run_single_upsets();
    for (int site = 0; site < SITES; site++) begin
      if (site_valid[site]) begin
        check(alone_count[site] > 0, $sformatf(
              "%s never raised the column correction on its own", site_name[site]));
      end
    end
    run_double_upsets();
    report();
    $finish;
  end

endmodule
