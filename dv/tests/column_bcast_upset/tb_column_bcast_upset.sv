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
  localparam int unsigned FLIP_W = 64;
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

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  initial begin
    #1 $assertoff;
    repeat (RESET_CLOCKS) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    $asserton;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "FAIL: cycle limit reached");
  end

  // CHECK BOOKKEEPING
  int unsigned checks = 0;
  int unsigned errors = 0;
  bit          expect_damage = 1'b0;  // double upsets are running
  int unsigned damage = 0;  // mismatches seen while they run

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("FAIL at cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  // A mismatch is an error with single upsets and the expected outcome with
  // double ones.
  function automatic void compare(bit condition, string message);
    checks++;
    if (!condition) begin
      if (expect_damage) damage++;
      else fail(message);
    end
  endfunction

  // DESIGN UNDER TEST
  bcast_t                                           bcast = '0;
  logic          [   PIXEL_ROWS-1:0][CORE_SIZE-1:0] discriminator = '0;
  pixel_analog_t [   PIXEL_ROWS-1:0][CORE_SIZE-1:0] pixel_analog;
  logic          [HIT_OR_GROUPS-1:0]                hit_or;
  logic                                             col_valid;
  col_word_t                                        col_word;
  logic          [       LOSS_W-1:0]                col_lost;
  pixcfg_rsp_t                                      pixcfg_rsp;
  logic                                             seu;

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
  // Each hook owns one triplicated register and flips the copies named by
  // the upset event when the event names its site.
  bit [SITES-1:0] site_valid = '0;
  int unsigned site_width[SITES];
  int unsigned site_delay[SITES];  // clocks from the upset to seu_o
  string site_name[SITES];
  int unsigned flip_site;
  logic [2:0] flip_copies;
  logic [FLIP_W-1:0] flip_mask;
  event flip_event;
  int unsigned flip_count[SITES][3];  // per copy
  int unsigned alone_count[SITES];  // seu_o pulses owed to this site only

  `define FLIP_HOOK(ID, PATH, DELAY, NAME) \
  initial begin \
    site_valid[ID] = 1'b1; \
    site_width[ID] = $bits(PATH.q_o); \
    site_delay[ID] = DELAY; \
    site_name[ID]  = NAME; \
    if (site_width[ID] > FLIP_W) $fatal(1, "FAIL: %s is wider than the flip mask", NAME); \
  end \
  always @(flip_event) begin \
    if (flip_site == ID) begin \
      if (flip_copies[0]) PATH.u_copy_a.value_q = PATH.u_copy_a.value_q ^ flip_mask; \
      if (flip_copies[1]) PATH.u_copy_b.value_q = PATH.u_copy_b.value_q ^ flip_mask; \
      if (flip_copies[2]) PATH.u_copy_c.value_q = PATH.u_copy_c.value_q ^ flip_mask; \
    end \
  end

  // A spine register reports through the return register of its own segment,
  // and a core or the head through one register of its own first.
  for (genvar segment = 0; segment < ROW_HOPS; segment++) begin : g_spine_hook
    localparam int unsigned DELAY = ROW_HOPS - 1 - segment;

    `FLIP_HOOK(segment * ROW_HOPS, u_column.g_segment[segment].u_station.u_timing, 1 + segment,
               $sformatf("station of segment %0d", segment))

    for (genvar stage = 0; stage < DELAY; stage++) begin : g_stage
      `FLIP_HOOK(segment * ROW_HOPS + 1 + stage,
                 u_column.g_segment[segment].u_delay.g_stage[stage].u_stage.u_timing, 1 + segment,
                 $sformatf("delay %0d of segment %0d", stage, segment))
    end
  end

  for (genvar row = 0; row < CORE_ROWS; row++) begin : g_core_hook
    `FLIP_HOOK(CORE_BASE + row, u_column.g_core[row].u_core.u_bcast.u_timing, 2 + segment_of(row),
               $sformatf("broadcast register of core %0d", row))
  end

  `FLIP_HOOK(HEAD_FLUSH_SITE, u_column.u_head.u_flush, 1 + ROW_HOPS, "column head flush")
  `FLIP_HOOK(HEAD_TRIGGER_SITE, u_column.u_head.u_trigger, 1 + ROW_HOPS, "column head trigger")

  `undef FLIP_HOOK

  function automatic int unsigned random_site();
    int unsigned site;
    do site = $urandom_range(0, SITES - 1); while (!site_valid[site]);
    return site;
  endfunction

  // REFERENCE
  // The foot input of every clock is kept. Every core sees it at its spine
  // tap ROW_HOPS clocks later, and in its own register one clock after that.
  localparam int unsigned HISTORY = 64;
  bcast_t sent[HISTORY];

  initial foreach (sent[index]) sent[index] = '0;

  function automatic bcast_t sent_before(int unsigned clocks);
    return (cycle < clocks) ? '0 : sent[(cycle-clocks)%HISTORY];
  endfunction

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

  // TRAFFIC
  // Every field is random on every clock. Pixel configuration requests keep
  // a gap, because a core answers one read at a time.
  int unsigned op_wait = 0;

  function automatic bcast_t random_bcast();
    bcast_t next;
    next = '0;
    next.bx_strobe = 1'($urandom);
    next.bx_stamp = STAMP_W'($urandom);
    next.expire_valid = 1'($urandom);
    next.expire_stamp = STAMP_W'($urandom);
    next.trig_valid = 1'($urandom);
    next.trig_stamp = STAMP_W'($urandom);
    next.trig_tag = TAG_W'($urandom);
    next.flush = $urandom_range(0, 15) == 0;
    next.tot_limit = TOT_W'($urandom);
    next.tw_enable = 1'($urandom);
    next.tw_threshold = TOT_W'($urandom);
    next.pixcfg.column_mask = MAX_CORE_COLS'({32'($urandom), 32'($urandom)});
    next.pixcfg.pixel_mask = CORE_SIZE'($urandom);
    next.pixcfg.row = PIX_ROW_W'($urandom_range(0, PIXEL_ROWS - 1));
    next.pixcfg.read_column = PIX_COL_W'($urandom_range(0, CORE_SIZE - 1));
    next.pixcfg.field_mask = PIXEL_CFG_W'($urandom);
    next.pixcfg.data = pixel_cfg_t'(PIXEL_CFG_W'($urandom));
    if (op_wait == 0 && $urandom_range(0, 3) == 0) begin
      next.pixcfg.op = ($urandom_range(0, 1) == 0) ? PIXCFG_WRITE : PIXCFG_READ;
      op_wait = OP_GAP;
    end else begin
      next.pixcfg.op = PIXCFG_NONE;
      if (op_wait > 0) op_wait--;
    end
    return next;
  endfunction

  // Flips one copy, or two copies alike, of one register on the clock now
  // running, and books the correction pulse it must cause.
  task automatic flip(int unsigned site, bit twice);
    int unsigned bit_index;
    int unsigned first;
    longint      due;
    bit_index = $urandom_range(0, site_width[site] - 1);
    flip_mask = FLIP_W'(1) << bit_index;
    if (!twice && $urandom_range(0, 3) == 0) begin
      flip_mask = {32'($urandom), 32'($urandom)};
      if (site_width[site] < FLIP_W) flip_mask &= (FLIP_W'(1) << site_width[site]) - 1;
      if (flip_mask == '0) flip_mask = FLIP_W'(1) << bit_index;
    end
    first = $urandom_range(0, 2);
    flip_copies = 3'b001 << first;
    if (twice) flip_copies |= 3'b001 << ((first + 1 + $urandom_range(0, 1)) % 3);
    for (int copy = 0; copy < 3; copy++) begin
      if (flip_copies[copy]) flip_count[site][copy]++;
    end
    flip_site = site;
    ->flip_event;

    due = cycle + site_delay[site];
    if (due_count.exists(due)) due_count[due]++;
    else due_count[due] = 1;
    due_site[due] = site;
  endtask

  function automatic void send_random();
    bcast = random_bcast();
    sent[cycle%HISTORY] = bcast;
  endfunction

  int unsigned clocks = 20_000;
  int unsigned double_upsets = 100;
  int unsigned flips = 0;

  initial begin
    void'($value$plusargs("clocks=%d", clocks));
    void'($value$plusargs("double_upsets=%d", double_upsets));
    foreach (flip_count[site, copy]) flip_count[site][copy] = 0;
    foreach (alone_count[site]) alone_count[site] = 0;

    // single upsets, at most one per clock
    repeat (START_CLOCK) @(negedge clk);
    repeat (clocks) begin
      @(negedge clk);
      send_random();
      if ($urandom_range(0, 3) != 0) begin
        flip(random_site(), 1'b0);
        flips++;
      end
    end

    for (int site = 0; site < SITES; site++) begin
      if (site_valid[site]) begin
        check(flip_count[site][0] > 0 && flip_count[site][1] > 0 && flip_count[site][2] > 0,
              $sformatf("%s was not upset in every copy", site_name[site]));
        check(alone_count[site] > 0, $sformatf(
              "%s never raised the column correction on its own", site_name[site]));
      end
    end

    // Double upsets beat the vote. Each must show at a core or the head, so
    // the checks above are known to see a wrong value. The design assertions
    // see it too, so they are off from here on.
    repeat (DOUBLE_GAP) begin
      @(negedge clk);
      send_random();
    end
    $assertoff;
    expect_damage = 1'b1;
    for (int round = 0; round < double_upsets; round++) begin
      int unsigned site;
      int unsigned damage_before;
      site = (round < SITES && site_valid[round]) ? round : random_site();
      damage_before = damage;
      for (int clock = 0; clock < DOUBLE_GAP; clock++) begin
        @(negedge clk);
        send_random();
        if (clock == 0) flip(site, 1'b1);
      end
      check(damage > damage_before, $sformatf("double upset of %s was not seen", site_name[site]));
    end
    expect_damage = 1'b0;

    $display("%0d single upsets over %0d clocks, %0d double upsets, %0d mismatches from them",
             flips, clocks, double_upsets, damage);
    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED: %0d of %0d checks failed", errors, checks);
    $finish;
  end

endmodule
