// Formatter bench with sources and checks, optionally through the block FIFO, lanes and receiver.
module fmt_bench
  import omr_pkg::*;
  import fmt_tb_pkg::*;
  import lane_rx_pkg::*;
#(
    parameter bit WITH_LANES = 0,
    parameter int EVENTS = 1000,
    parameter int MAX_RECORDS = 60,
    parameter int GAP_PERCENT = 30,  // chance that the source sits out a clock
    parameter bit LOAD = 0,  // source and readbacks never sit out
    parameter int READY_PERCENT = 70,  // block_ready without lanes
    parameter int READBACKS = 200,
    parameter int READBACK_PERCENT = 3,
    parameter int SERVICE_SLOTS = 0,
    parameter int STATUS_PERIOD = 5,
    parameter int LANE_MODE = 2,
    parameter int MODE_CHANGES = 0,
    parameter int MARKER_PERIOD = 16,
    parameter bit SKEW = 0,
    parameter int LONG_RECORDS = 0,  // one event of this size halfway through, when set
    parameter longint MAX_CYCLES = 2_000_000
);

  localparam int SLOTS_LIMIT = (SERVICE_SLOTS < 16) ? 16 : SERVICE_SLOTS;
  localparam int MARKER_LIMIT = (MARKER_PERIOD < 16) ? 16 : MARKER_PERIOD;
  localparam int LOADED_LEVEL = 8;
  localparam int SHARE_SETTLE = 600;
  localparam int QUIET_STATUS = 20;

  // CLOCK, RESET AND CROSSINGS
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [2:0] phase_q;
  logic [31:0] crossing_q;
  logic bx_strobe;
  longint cycle = 0;

  always #1 clk = ~clk;

  // Reset falls at time zero so that the asynchronous reset of every flop fires.
  initial begin
    #0 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
      crossing_q <= '0;
    end else begin
      phase_q <= phase_q + 3'd1;
      if (phase_q == 3'd7) crossing_q <= crossing_q + 1;
    end
  end

  assign bx_strobe = (phase_q == 3'd7);

  always @(posedge clk) begin
    cycle++;
    if (cycle > MAX_CYCLES) $fatal(1, "FAIL watchdog: %0d cycles", cycle);
  end

  // DESIGN
  logic [CHIP_ID_W-1:0] chip_id = 3'd5;
  logic evt_valid = 1'b0;
  logic evt_ready;
  evt_beat_t evt_beat;
  logic readback_valid = 1'b0;
  logic readback_ready;
  readback_t readback;
  status_t status;
  logic [15:0] status_period = (WITH_LANES && SKEW) ? 16'd0 : 16'(STATUS_PERIOD);
  logic block_valid;
  logic block_ready;
  block_t block;
  lane_mode_e lane_mode = lane_mode_e'(LANE_MODE);
  logic fifo_valid;
  logic fifo_ready;
  block_t fifo_block;
  logic [LANES-1:0][LANE_WORD_W-1:0] lane_word;

  assign status = status_of(crossing_q[15:0]);

  omr_formatter u_formatter (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .bx_strobe_i     (bx_strobe),
      .chip_id_i       (chip_id),
      .evt_valid_i     (evt_valid),
      .evt_i           (evt_beat),
      .evt_ready_o     (evt_ready),
      .readback_valid_i(readback_valid),
      .readback_i      (readback),
      .readback_ready_o(readback_ready),
      .status_i        (status),
      .service_slots_i (8'(SERVICE_SLOTS)),
      .status_period_i (status_period),
      .block_valid_o   (block_valid),
      .block_o         (block),
      .block_ready_i   (block_ready)
  );

  if (WITH_LANES) begin : g_lanes
    omr_block_fifo u_block_fifo (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .push_valid_i(block_valid),
        .push_block_i(block),
        .push_ready_o(block_ready),
        .pop_valid_o (fifo_valid),
        .pop_block_o (fifo_block),
        .pop_ready_i (fifo_ready)
    );

    omr_lanes u_lanes (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .bx_strobe_i    (bx_strobe),
        .lane_mode_i    (lane_mode),
        .marker_period_i(16'(MARKER_PERIOD)),
        .block_valid_i  (fifo_valid),
        .block_i        (fifo_block),
        .block_ready_o  (fifo_ready),
        .lane_word_o    (lane_word)
    );
  end else begin : g_sink
    logic ready_q = 1'b0;
    always @(posedge clk) ready_q <= ($urandom_range(0, 99) < READY_PERCENT);
    assign block_ready = ready_q;
    assign fifo_valid  = 1'b0;
    assign fifo_ready  = 1'b0;
    assign fifo_block  = '0;
    assign lane_word   = '0;
  end

  // CHECKERS
  fmt_checker blocks_check = new();
  tb_check bench_check = new("bench");
  link_rx link;
  block_t formatter_out[$];

  initial begin
    blocks_check.chip_id = chip_id;
    blocks_check.status_period = STATUS_PERIOD;
    if (WITH_LANES && SKEW) begin
      wait (cycle >= source_start);
      @(negedge clk);
      blocks_check.status_origin = crossing_q[15:0];
      status_period = 16'(STATUS_PERIOD);
    end
  end

  // EVENT SOURCE
  // Traffic waits for the second marker when lanes start late, because a
  // receiver that missed the first one cannot place the slots before it.
  evt_beat_t beats[$];
  int events_made = 0;
  longint source_start = WITH_LANES && SKEW ? longint'(MARKER_LIMIT) * 33 / 16 * 8 + 200 : 20;
  bit source_done;
  int source_roll;

  assign source_done = (events_made == EVENTS) && (beats.size() == 0);

  always @(posedge clk) begin
    if (rst_n) begin
      if (evt_valid && evt_ready) void'(beats.pop_front());
      while (beats.size() < 4 && events_made < EVENTS && cycle >= source_start) begin
        fmt_event event_item;
        if (LONG_RECORDS > 0 && events_made == EVENTS / 2) begin
          event_item = matrix_event(LONG_RECORDS);
        end else begin
          event_item = random_event(MAX_RECORDS);
        end
        blocks_check.expected.push_back(event_item);
        event_beats(event_item, beats);
        events_made++;
      end
      source_roll = $urandom_range(0, 99);
      if (beats.size() != 0 && (LOAD || (evt_valid && !evt_ready) || source_roll >= GAP_PERCENT))
      begin
        evt_valid <= 1'b1;
        evt_beat  <= beats[0];
      end else begin
        evt_valid <= 1'b0;
      end
    end
  end

  // READBACK SOURCE
  int readbacks_made = 0;
  bit readback_wait;
  int readback_roll;

  always @(posedge clk) begin
    if (rst_n) begin
      readback_wait = readback_valid && !readback_ready;
      readback_roll = $urandom_range(0, 99);
      if (readback_valid && readback_ready) begin
        blocks_check.readbacks.push_back(readback);
        readbacks_made++;
      end
      if (readback_wait) begin
        readback_valid <= 1'b1;
      end else if (readbacks_made < READBACKS && cycle >= source_start &&
                   (LOAD || readback_roll < READBACK_PERCENT)) begin
        readback_valid <= 1'b1;
        readback <= readback_t'(24'($urandom));
      end else begin
        readback_valid <= 1'b0;
      end
    end
  end

  // FORMATTER OUTPUT AND SERVICE SHARE
  int since_service = 0;
  bit service_seen = 0;
  longint busy_since = 0;
  longint full_since = 0;  // source, readbacks and sink all busy
  longint last_service = 0;
  int share_services = 0;
  int share_blocks = 0;
  int quiet_status = 0;
  bit quiet = 0;

  function automatic bit is_service(block_t value);
    return value.control && (value.payload[63:56] == BLK_READBACK ||
                             value.payload[63:56] == BLK_STATUS);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (!evt_valid) busy_since = cycle;
      if (!evt_valid || !readback_valid || !block_ready) full_since = cycle;
      if (block_valid && block_ready) begin
        formatter_out.push_back(block);
        if (!WITH_LANES) blocks_check.put_block(block);
        if (is_service(block)) begin
          if (service_seen && evt_valid && last_service - busy_since > SHARE_SETTLE) begin
            bench_check.check(
                since_service >= SLOTS_LIMIT - 1, $sformatf(
                "service block after %0d blocks, limit %0d", since_service, SLOTS_LIMIT));
            share_services++;
            share_blocks += since_service + 1;
          end
          if (service_seen && last_service - full_since > SHARE_SETTLE) begin
            bench_check.check(
                since_service <= SLOTS_LIMIT + 1, $sformatf(
                "service block held back for %0d blocks, limit %0d", since_service, SLOTS_LIMIT));
          end
          if (quiet && block.payload[63:56] == BLK_STATUS) quiet_status++;
          since_service = 0;
          service_seen  = 1;
          last_service  = cycle;
        end else begin
          since_service++;
        end
      end
    end
  end

  // LANE WORDS AND RECEIVER
  int fiber_lane[$];
  int fiber_drop[LANES];
  logic [LANES-1:0][LANE_WORD_W-1:0] phase0_word;
  int fifo_level = 0;
  int crossing_low[$];  // lowest FIFO level seen in each crossing
  int level_low;

  initial begin
    link = new(MARKER_PERIOD);
    for (int fiber = 0; fiber < LANES; fiber++) fiber_lane.push_back(fiber);
    if (SKEW) fiber_lane.shuffle();
    for (int fiber = 0; fiber < LANES; fiber++) begin
      fiber_drop[fiber] = (SKEW && fiber != 0) ? $urandom_range(1, 3 * 66) : 0;
      link.lanes[fiber] = new($sformatf("fiber%0d", fiber), fiber_drop[fiber] == 0);
    end
    level_low = 0;
  end

  always @(posedge clk) begin
    if (WITH_LANES) begin
      if (!rst_n) begin
        bench_check.check(lane_word == '0, "lane words not zero in reset");
      end else begin
        fifo_level += int'(block_valid && block_ready) - int'(fifo_valid && fifo_ready);
        if (fifo_level < level_low) level_low = fifo_level;
        if (phase_q == 3'd0) begin
          phase0_word = lane_word;
          if (crossing_q == 0) bench_check.check(lane_word == '0, "lane words in crossing 0");
        end else begin
          bench_check.check(lane_word == phase0_word, $sformatf(
                            "lane words changed in phase %0d", phase_q));
        end
        if (phase_q == 3'd7) begin
          crossing_low.push_back(level_low);
          level_low = fifo_level;
          foreach (fiber_lane[fiber]) begin
            for (int position = LANE_WORD_W - 1; position >= 0; position--) begin
              if (fiber_drop[fiber] > 0) fiber_drop[fiber]--;
              else link.lanes[fiber].put_bit(lane_word[fiber_lane[fiber]][position]);
            end
          end
        end
      end
    end
  end

  // LANE MODE CHANGES
  logic [1:0] modes_written[$];

  function automatic logic [1:0] effective_mode(logic [1:0] mode);
    return (mode == 2'd3) ? 2'(LANES_FOUR) : mode;
  endfunction

  initial begin
    modes_written.push_back(effective_mode(2'(LANE_MODE)));
    if (WITH_LANES && MODE_CHANGES > 0) begin
      wait (events_made > 0);
      for (int change = 0; change < MODE_CHANGES; change++) begin
        logic [1:0] mode;
        repeat ($urandom_range(MARKER_LIMIT * 3, MARKER_LIMIT * 8) * 8) @(posedge clk);
        do mode = 2'($urandom); while (effective_mode(mode) == effective_mode(2'(lane_mode)));
        lane_mode <= lane_mode_e'(mode);
        modes_written.push_back(effective_mode(mode));
        $display("crossing %0d: lane mode %0d", crossing_q, mode);
      end
    end
  end

  // IDLE SLOTS UNDER LOAD
  // Slot k is taken from the FIFO in crossing 66k/32, one crossing before its
  // first bit leaves, so a FIFO that held LOADED_LEVEL blocks through that
  // crossing and the two before must fill every active lane.
  task automatic check_loaded_slots();
    int loaded = 0;
    for (int slot = 0; slot < link.slots; slot++) begin
      int unsigned link_slot = link.anchor_slot + slot;
      int crossing = link_slot * 66 / 32;
      bit full = (crossing >= 2) && (crossing < crossing_low.size());
      for (int back = 0; back <= 2 && full; back++) begin
        full = crossing_low[crossing-back] >= LOADED_LEVEL;
      end
      if (full && !link.slot_marker[slot]) begin
        loaded++;
        bench_check.check(
            link.slot_idle[slot] == 0, $sformatf(
            "slot %0d sent %0d idle blocks with the FIFO loaded", link_slot, link.slot_idle[slot]));
      end
    end
    $display("loaded slots %0d", loaded);
    bench_check.check(loaded > 0, "no slot ran with a loaded FIFO");
  endtask

  // END OF TEST
  initial begin
    wait (rst_n);
    wait (source_done && readbacks_made == READBACKS);
    do begin
      repeat (200) @(posedge clk);
    end while (block_valid || evt_valid || (WITH_LANES && fifo_level != 0));

    if (STATUS_PERIOD != 0 && !WITH_LANES) begin
      quiet = 1;
      repeat (QUIET_STATUS * STATUS_PERIOD * 8) @(posedge clk);
      quiet = 0;
      bench_check.check(quiet_status >= QUIET_STATUS - 1, $sformatf(
                        "%0d status blocks in %0d idle periods", quiet_status, QUIET_STATUS));
    end
    status_period = '0;
    do begin
      repeat (200) @(posedge clk);
    end while (block_valid || (WITH_LANES && fifo_level != 0));
    repeat (40 * 8) @(posedge clk);

    if (WITH_LANES) begin
      link.merge();
      bench_check.check(
          link.merged.size() == formatter_out.size(), $sformatf(
          "receiver has %0d blocks, formatter wrote %0d", link.merged.size(), formatter_out.size()
          ));
      foreach (link.merged[index]) begin
        if (index < formatter_out.size()) begin
          bench_check.check(link.merged[index] == formatter_out[index], $sformatf(
                            "block %0d differs after the lanes", index));
        end
        blocks_check.put_block(link.merged[index]);
      end
      bench_check.check(link.modes_seen == modes_written, $sformatf(
                        "marker modes %p, written %p", link.modes_seen, modes_written));
      for (int fiber = 0; fiber < LANES; fiber++) begin
        if (link.lanes[fiber].from_reset) begin
          bench_check.check(link.lanes[fiber].blocks.size() > 0 && link.is_marker(
                            link.lanes[fiber].blocks[0]
                            ) && link.lanes[fiber].blocks[0].payload[51:36] == 0, $sformatf(
                            "fiber %0d does not open with marker 0", fiber));
        end
      end
      check_loaded_slots();
      $display("slots %0d, markers %0d, merged blocks %0d", link.slots, link.markers,
               link.merged.size());
    end
    blocks_check.finish();
    blocks_check.report();
    if (LOAD) begin
      $display("service share %0d of %0d blocks under load", share_services, share_blocks);
      bench_check.check(share_services > 0, "no service block under load");
    end

    // COVERAGE
    bench_check.check(blocks_check.events_done == EVENTS, "events decoded");
    bench_check.check(blocks_check.readbacks_done == READBACKS, "readbacks decoded");
    if (EVENTS >= 200) begin
      foreach (blocks_check.code_cases[code]) begin
        bench_check.check(blocks_check.code_cases[code] > 0, $sformatf(
                          "record code %s never used", code_case_e'(code)));
      end
      bench_check.check(blocks_check.spanning > 0, "no record spans two blocks");
      bench_check.check(blocks_check.empty_events > 0, "no event without records");
    end
    if (LONG_RECORDS > 0) begin
      bench_check.check(
          blocks_check.max_records == LONG_RECORDS, $sformatf(
          "largest event %0d records, expected %0d", blocks_check.max_records, LONG_RECORDS));
    end
    if (READBACKS > 0 && EVENTS >= 200) begin
      bench_check.check(blocks_check.service_inside > 0, "no service block inside an event");
    end

    $display("checks: blocks %0d, link %0d, bench %0d", blocks_check.checks, link.checks,
             bench_check.checks);
    for (int fiber = 0; fiber < LANES; fiber++) begin
      bench_check.check(link.lanes[fiber].errors == 0, $sformatf("fiber %0d receiver errors", fiber
                        ));
    end
    if (blocks_check.errors == 0 && link.errors == 0 && bench_check.errors == 0 &&
        blocks_check.checks > 0 && bench_check.checks > 0 && (!WITH_LANES || link.checks > 0)) begin
      $display("TEST PASSED");
    end else begin
      $display("FAIL: %0d block, %0d link, %0d bench errors", blocks_check.errors, link.errors,
               bench_check.errors);
    end
    $finish;
  end

endmodule
