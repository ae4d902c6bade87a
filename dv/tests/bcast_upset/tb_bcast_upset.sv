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

  function automatic int unsigned side_of(int unsigned column);
    return (column < LEFT_COLS) ? 0 : 1;
  endfunction

  function automatic int unsigned group_of(int unsigned column);
    int unsigned distance;
    distance = (column < LEFT_COLS) ? LEFT_COLS - 1 - column : column - LEFT_COLS;
    return distance / SPAN;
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
  bcast_t        [    CORE_COLS-1:0]                foot;
  logic                                             strobe;
  logic                                             spine_seu;
  pixel_analog_t [    CORE_SIZE-1:0][CORE_SIZE-1:0] pixel_analog;
  logic          [HIT_OR_GROUPS-1:0]                hit_or;
  logic                                             up_ready;
  logic                                             down_valid;
  col_word_t                                        down_word;
  logic          [       LOSS_W-1:0]                lost_out;
  pixcfg_rsp_t                                      pixcfg_rsp;
  logic                                             core_seu;
  logic                                             token_valid;
  col_word_t                                        token_word;
  logic                                             head_seu;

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
  // Each hook owns one triplicated register and flips the copies named by
  // the upset event when the event names its site.
  bit [SITES-1:0] site_valid = '0;
  int unsigned site_width[SITES];
  int unsigned site_group[SITES];  // edge station that reports it
  string site_name[SITES];
  int unsigned flip_site;
  logic [2:0] flip_copies;
  logic [63:0] flip_mask;
  event flip_event;
  int unsigned flip_count[SITES][3];  // per copy

  `define FLIP_HOOK(ID, PATH, GROUP, NAME) \
  initial begin \
    site_valid[ID] = 1'b1; \
    site_width[ID] = $bits(PATH.q_o); \
    site_group[ID] = GROUP; \
    site_name[ID]  = NAME; \
  end \
  always @(flip_event) begin \
    if (flip_site == ID) begin \
      if (flip_copies[0]) PATH.u_copy_a.value_q = PATH.u_copy_a.value_q ^ flip_mask; \
      if (flip_copies[1]) PATH.u_copy_b.value_q = PATH.u_copy_b.value_q ^ flip_mask; \
      if (flip_copies[2]) PATH.u_copy_c.value_q = PATH.u_copy_c.value_q ^ flip_mask; \
    end \
  end

  for (genvar side = 0; side < 2; side++) begin : g_station_hook
    localparam int unsigned SIDE_COLS = (side == 0) ? LEFT_COLS : RIGHT_COLS;
    for (genvar hop = 0; hop < (SIDE_COLS + SPAN - 1) / SPAN; hop++) begin : g_hop
      `FLIP_HOOK(side * COL_HOPS + hop,
                 u_spine.g_side[side].g_hop[hop].g_station.u_station.u_timing, hop, $sformatf(
                 "station %0d of side %0d", hop, side))
    end
  end

  for (genvar column = 0; column < CORE_COLS; column++) begin : g_pad_hook
    localparam int unsigned PAD = LATENCY - group_of(column) - 1;
    for (genvar stage = 0; stage < PAD; stage++) begin : g_stage
      `FLIP_HOOK(PAD_BASE + column * LATENCY + stage,
                 u_spine.g_column[column].u_pad.g_stage[stage].u_stage.u_timing, group_of(column),
                 $sformatf("pad %0d of column %0d", stage, column))
    end
  end

  `FLIP_HOOK(CORE_SITE, u_core.u_bcast.u_timing, 0, "core broadcast register")
  `FLIP_HOOK(HEAD_SITE, u_head.u_flush, 0, "column head flush")
  `FLIP_HOOK(STROBE_SITE, u_spine.u_strobe, 0, "strobe chain at the centre")

  `undef FLIP_HOOK

  function automatic int unsigned random_site();
    int unsigned site;
    do site = $urandom_range(0, SITES - 1); while (!site_valid[site]);
    return site;
  endfunction

  // REFERENCE
  // The input of every clock is kept, and each output is compared with the
  // input of its own number of clocks before.
  localparam int unsigned HISTORY = 64;
  bcast_t sent[HISTORY];

  initial foreach (sent[index]) sent[index] = '0;

  function automatic bcast_t sent_before(int unsigned clocks);
    return (cycle < clocks) ? '0 : sent[(cycle-clocks)%HISTORY];
  endfunction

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
    next.pixcfg.row = PIX_ROW_W'($urandom_range(0, 2 * CORE_SIZE - 1));
    next.pixcfg.read_column = PIX_COL_W'($urandom_range(0, CORE_COLS * CORE_SIZE - 1));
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
    bit_index = $urandom_range(0, site_width[site] - 1);
    flip_mask = 64'(1) << bit_index;
    if (!twice && $urandom_range(0, 3) == 0) begin
      flip_mask = {32'($urandom), 32'($urandom)};
      if (site_width[site] < 64) flip_mask &= (64'(1) << site_width[site]) - 1;
      if (flip_mask == '0) flip_mask = 64'(1) << bit_index;
    end
    first = $urandom_range(0, 2);
    flip_copies = 3'b001 << first;
    if (twice) flip_copies |= 3'b001 << ((first + 1 + $urandom_range(0, 1)) % 3);
    for (int copy = 0; copy < 3; copy++) begin
      if (flip_copies[copy]) flip_count[site][copy]++;
    end
    flip_site = site;
    ->flip_event;

    if (site == CORE_SITE) core_due[cycle+1] = 1'b1;
    else if (site == HEAD_SITE) head_due[cycle] = 1'b1;
    else spine_due[cycle+2+site_group[site]] = 1'b1;
  endtask

  int unsigned clocks = 20_000;
  int unsigned double_upsets = 100;
  int unsigned flips = 0;

  initial begin
    void'($value$plusargs("clocks=%d", clocks));
    void'($value$plusargs("double_upsets=%d", double_upsets));
    foreach (flip_count[site, copy]) flip_count[site][copy] = 0;

    // single upsets, at most one per clock
    repeat (START_CLOCK) @(negedge clk);
    repeat (clocks) begin
      @(negedge clk);
      bcast = random_bcast();
      sent[cycle%HISTORY] = bcast;
      if ($urandom_range(0, 3) != 0) begin
        flip(random_site(), 1'b0);
        flips++;
      end
    end

    for (int site = 0; site < SITES; site++) begin
      if (site_valid[site]) begin
        check(flip_count[site][0] > 0 && flip_count[site][1] > 0 && flip_count[site][2] > 0,
              $sformatf("%s was not upset in every copy", site_name[site]));
      end
    end

    // Double upsets beat the vote. Each must show at a foot, the core register
    // or the head, so the checks above are known to see a wrong value. The
    // design assertions see it too, so they are off from here on.
    repeat (DOUBLE_GAP) begin
      @(negedge clk);
      bcast = random_bcast();
      sent[cycle%HISTORY] = bcast;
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
        bcast = random_bcast();
        sent[cycle%HISTORY] = bcast;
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
