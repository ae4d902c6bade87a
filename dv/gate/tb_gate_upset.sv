// Synthesized periphery under traffic with one copy of every triplicated register flipped.
`timescale 1ns / 1ps

module tb_gate_upset;

  import omr_pkg::*;

  `include "upset_sites.svh"

  localparam int unsigned CORE_COLS = NETLIST_COLS;
  localparam int unsigned RESET_CLOCKS = 16;
  localparam int unsigned SYNC_FRAMES = 6;
  localparam int unsigned LATENCY = MIN_LATENCY;
  localparam int unsigned SLOT_SITES = 8;  // sites flipped on one clock edge
  localparam int unsigned KIND_GAP = 8;  // clocks between two unit kinds
  localparam int unsigned WORD_DELAY = 24;  // clocks from a trigger to the first column word
  localparam int unsigned QUEUE_DEPTH = 256;
  localparam int unsigned READ_TIMEOUT = 4000;
  localparam int unsigned DRAIN_TIMEOUT = 20000;
  localparam logic [4:0] CHIP_BROADCAST = 5'b10000;

  // DUT
  logic                                        clk;
  logic                                        rst_n;
  logic      [           3:0]                  cmd_nibble;
  logic                                        bx_clk;
  logic      [     LANES-1:0][LANE_WORD_W-1:0] lane_word;
  logic                                        cal_inject;
  logic      [CAL_FINE_W-1:0]                  cal_fine_delay;
  logic      [           2:0]                  adc_select;
  logic                                        adc_start;
  bcast_t                                      bcast;
  logic      [ CORE_COLS-1:0]                  col_valid;
  col_word_t [ CORE_COLS-1:0]                  col_word;
  logic      [ CORE_COLS-1:0]                  col_ready;

  omr_periphery u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .chip_id_i       ('0),
      .cmd_nibble_i    (cmd_nibble),
      .bx_clk_o        (bx_clk),
      .lane_word_o     (lane_word),
      .cal_inject_o    (cal_inject),
      .cal_fine_delay_o(cal_fine_delay),
      .adc_select_o    (adc_select),
      .adc_start_o     (adc_start),
      .adc_valid_i     (1'b0),
      .adc_data_i      ('0),
      .bcast_o         (bcast),
      .col_valid_i     (col_valid),
      .col_word_i      (col_word),
      .col_ready_o     (col_ready),
      .col_lost_i      ('0),
      .lost_i          (1'b0),
      .pixcfg_rsp_i    ('0),
      .matrix_seu_i    (1'b0)
  );

  // The readback leaves through the lanes as a scrambled block, so the bench
  // takes it at the port of the register file, which is kept as a module.
  logic      readback_valid;
  logic      readback_ready;
  readback_t readback;

  assign readback_valid = u_dut.u_global_regs.readback_valid_o;
  assign readback_ready = u_dut.u_global_regs.readback_ready_i;
  assign readback = u_dut.u_global_regs.readback_o;

  // NETLIST VERSION
  // A netlist from older RTL would shift every field of the broadcast.
  initial begin
    if (NETLIST_BCAST_W != $bits(bcast_t) || NETLIST_COL_WORD_W != $bits(col_word_t)) begin
      $fatal(1,
             "netlist ports (broadcast %0d, column word %0d bits) do not match the RTL (%0d, %0d)",
             NETLIST_BCAST_W, NETLIST_COL_WORD_W, $bits(bcast_t), $bits(col_word_t));
    end
  end

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #1.5625 clk = ~clk;
  end

  // RUN MODE
  // The golden run writes the outputs of every clock, and the upset run
  // compares its own against them.
  bit          inject;
  string       run_name;
  string       trace_path;
  int          trace_file;
  bit          tracing;
  int unsigned traced_clocks;
  int unsigned trace_mismatches;
  int unsigned errors;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("%0t: %s", $time, message);
  endtask

  // COMMAND STREAM
  logic        [15:0] frames       [$];
  logic        [15:0] frame;
  int unsigned        nibble_index;
  bit                 bx_previous;

  // SYMBOLS
  // Icarus takes no array parameters, so the bench carries the type symbols
  // of the specification and derives the data class from its rule. Along each
  // rotation cycle of the weight-four bytes, odd rotations of the smallest
  // member are data symbols, numbered in ascending order.
  localparam logic [7:0] SYNC = 8'h0F;
  localparam logic [7:0] SYNC_DATA = 8'hE2;
  localparam logic [7:0] IDLE = 8'h6C;
  localparam logic [7:0] IDLE_DATA = 8'hE4;
  localparam logic [7:0] TRIGGER_1 = 8'h5C;
  localparam logic [7:0] WRREG = 8'h9C;
  localparam logic [7:0] RDREG = 8'hAC;

  function automatic logic [7:0] data_type(input logic [2:0] high_bits);
    case (high_bits)
      3'd0: return 8'hB1;
      3'd1: return 8'hB2;
      3'd2: return 8'hB4;
      3'd3: return 8'hC3;
      3'd4: return 8'hC5;
      3'd5: return 8'hC6;
      3'd6: return 8'hC9;
      default: return 8'hCA;
    endcase
  endfunction

  function automatic bit data_class(input logic [7:0] symbol);
    logic [7:0] member;
    logic [7:0] smallest;
    int unsigned steps;
    member   = symbol;
    smallest = symbol;
    steps    = 0;
    for (int unsigned rotation = 1; rotation < 8; rotation++) begin
      member = {member[6:0], member[7]};
      if (member < smallest) begin
        smallest = member;
        steps    = rotation;
      end
    end
    // symbol is the smallest member rotated left by 8 - steps
    return ((8 - steps) % 8) % 2 == 1;
  endfunction

  function automatic logic [7:0] data_symbol(input int unsigned value);
    int unsigned found;
    logic [7:0] symbol;
    logic [7:0] result;
    found  = 0;
    result = 'x;
    for (int unsigned candidate = 0; candidate < 256; candidate++) begin
      symbol = candidate[7:0];
      if ($countones(symbol) == 4 && data_class(symbol)) begin
        if (found == value) result = symbol;
        found++;
      end
    end
    return result;
  endfunction

  function automatic logic [15:0] data_frame(input logic [7:0] value);
    return {data_type(value[7:5]), data_symbol(value[4:0])};
  endfunction

  task automatic write_reg(input logic [7:0] address, input logic [15:0] data);
    frames.push_back({WRREG, data_symbol(CHIP_BROADCAST)});
    frames.push_back(data_frame(address));
    frames.push_back(data_frame(data[15:8]));
    frames.push_back(data_frame(data[7:0]));
  endtask

  task automatic trigger(input logic [4:0] tag);
    frames.push_back({TRIGGER_1, data_symbol(tag)});
  endtask

  // READBACK
  logic [15:0] readback_data[256];
  bit          readback_seen[256];

  logic [ 7:0] addresses    [  $];

  task automatic read_regs();
    int unsigned waited;
    foreach (addresses[index]) begin
      readback_seen[addresses[index]] = 1'b0;
      frames.push_back({RDREG, data_symbol(CHIP_BROADCAST)});
      frames.push_back(data_frame(addresses[index]));
    end
    foreach (addresses[index]) begin
      waited = 0;
      while (!readback_seen[addresses[index]] && waited < READ_TIMEOUT) begin
        @(negedge clk);
        waited++;
      end
      if (!readback_seen[addresses[index]])
        fail($sformatf("no readback of register %h", addresses[index]));
    end
  endtask

  // COLUMN MODEL
  // Every broadcast trigger gets, in each column, a few records with its tag
  // and then the end token, in broadcast order.
  col_word_t                   queue_word    [CORE_COLS] [QUEUE_DEPTH];
  int unsigned                 queue_due     [CORE_COLS] [QUEUE_DEPTH];
  int unsigned                 queue_head    [CORE_COLS];
  int unsigned                 queue_tail    [CORE_COLS];
  logic        [CORE_COLS-1:0] ready_seen;
  int unsigned                 clocks;
  int unsigned                 triggers_seen;
  int unsigned                 words_moved;

  function automatic int unsigned mix(input int unsigned a, input int unsigned b);
    int unsigned value;
    value = a * 32'h9E3779B1 ^ b * 32'h85EBCA77;
    return value ^ (value >> 15);
  endfunction

  task automatic queue_push(input int unsigned column, input col_word_t word,
                            input int unsigned due);
    if (queue_tail[column] - queue_head[column] >= QUEUE_DEPTH) begin
      fail($sformatf("column %0d queue overflow", column));
    end else begin
      queue_word[column][queue_tail[column]%QUEUE_DEPTH] = word;
      queue_due[column][queue_tail[column]%QUEUE_DEPTH]  = due;
      queue_tail[column]++;
    end
  endtask

  task automatic column_words(input logic [TAG_W-1:0] tag);
    col_word_t                                      word;
    logic        [PIXELS_PER_REGION-1:0]            hit_map;
    logic        [PIXELS_PER_REGION-1:0][TOT_W-1:0] tot;
    int unsigned                                    hash;
    int unsigned                                    records;
    for (int unsigned column = 0; column < CORE_COLS; column++) begin
      hash    = mix(triggers_seen, column);
      records = (hash % 8 == 0) ? 1 + (hash >> 8) % 2 : 0;
      for (int unsigned record = 0; record < records; record++) begin
        hit_map = PIXELS_PER_REGION'(1 + (hash >> 4) % 15);
        tot     = '0;
        for (int pixel = 0; pixel < PIXELS_PER_REGION; pixel++) begin
          if (hit_map[pixel]) tot[pixel] = TOT_W'(1 + (hash >> (pixel * 3)) % 14);
        end
        word          = '0;
        word.tag      = tag;
        word.core_row = ROW_W'((hash >> 12) % 48);
        word.region   = REGION_W'(record * 5 + (hash >> 20) % 4);
        word.hit_map  = hit_map;
        word.tot      = tot;
        queue_push(column, word, clocks + WORD_DELAY + column % 8);
      end
      word       = '0;
      word.token = 1'b1;
      word.tag   = tag;
      queue_push(column, word, clocks + WORD_DELAY + column % 8);
    end
  endtask

  function automatic bit columns_idle();
    for (int unsigned column = 0; column < CORE_COLS; column++) begin
      if (queue_head[column] != queue_tail[column]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // EVERY CLOCK
  // Inputs change just after the falling edge. Outputs and ready are taken
  // once the inputs have settled, before the rising edge.
  string line;
  string expected;

  initial begin
    rst_n        = 1'b0;
    cmd_nibble   = '0;
    col_valid    = '0;
    col_word     = '0;
    ready_seen   = '0;
    nibble_index = 0;
    bx_previous  = 1'b0;
    for (int unsigned column = 0; column < CORE_COLS; column++) begin
      queue_head[column] = 0;
      queue_tail[column] = 0;
    end
  end

  always @(negedge clk) begin
    clocks++;

    // Command nibble at the start of every crossing, bit 3 first.
    if (rst_n && bx_clk && !bx_previous) begin
      if (nibble_index == 0) begin
        frame = (frames.size() > 0) ? frames.pop_front() : {IDLE, IDLE_DATA};
      end
      cmd_nibble   = frame[15-4*nibble_index-:4];
      nibble_index = (nibble_index + 1) % 4;
    end
    bx_previous = bx_clk;

    // Words taken on the rising edge just passed.
    for (int unsigned column = 0; column < CORE_COLS; column++) begin
      if (col_valid[column] && ready_seen[column]) begin
        queue_head[column]++;
        col_valid[column] = 1'b0;
        words_moved++;
      end
      if (!col_valid[column] && queue_head[column] != queue_tail[column] &&
          queue_due[column][queue_head[column]%QUEUE_DEPTH] <= clocks) begin
        col_valid[column] = 1'b1;
        col_word[column]  = queue_word[column][queue_head[column]%QUEUE_DEPTH];
      end
    end

    #0.4;
    ready_seen = col_ready;
    if (rst_n && bcast.trig_valid) begin
      column_words(bcast.trig_tag);
      triggers_seen++;
    end
    if (rst_n && readback_valid && readback_ready) begin
      readback_data[readback.addr] = readback.data;
      readback_seen[readback.addr] = 1'b1;
    end

    if (tracing) begin
      traced_clocks++;
      expected = $sformatf(
          "%h %h %h %b %b %h %h %b",
          lane_word,
          bcast,
          col_ready,
          bx_clk,
          cal_inject,
          cal_fine_delay,
          adc_select,
          adc_start
      );
      if (!inject) begin
        $fdisplay(trace_file, "%s", expected);
      end else if ($fgets(line, trace_file) == 0) begin
        trace_mismatches++;
        fail("golden trace ends early");
      end else if (line != {expected, "\n"}) begin
        trace_mismatches++;
        fail($sformatf(
             "clock %0d: outputs differ from the golden run\n  golden %s  upset  %s",
             clocks,
             line,
             expected
             ));
      end
    end
  end

  // UPSETS
  int unsigned sites_flipped;
  int unsigned upsets_seen;
  int unsigned corrections_seen;
  int unsigned register_file_flips;
  int unsigned logic_slots;
  int unsigned slot_sites[$];
  logic [2:0] bits;

  task automatic flip_all_sites();
    int unsigned site;
    int unsigned kind;
    site = 0;
    while (site < SITES) begin
      kind = site_kind(site);
      if (site > 0 && kind != site_kind(site - 1)) repeat (KIND_GAP) @(negedge clk);

      // FLIP
      // The force holds through the next rising edge only, so the copy stores
      // one wrong value and the vote must rewrite it on the edge after.
      slot_sites.delete();
      @(negedge clk);
      #0.5;
      while (slot_sites.size() < SLOT_SITES && site < SITES && site_kind(
          site
      ) == kind) begin
        slot_sites.push_back(site);
        if (inject) site_force(site);
        site++;
      end
      if (site_in_register_file(slot_sites[0])) register_file_flips += slot_sites.size();
      else logic_slots++;

      // UPSET STORED
      @(negedge clk);
      foreach (slot_sites[index]) begin
        if (inject) begin
          site_release(slot_sites[index]);
          bits = site_bits(slot_sites[index]);
          sites_flipped++;
          if (bits[2] !== bits[1] && bits[2] !== bits[0] && bits[1] === bits[0]) upsets_seen++;
          else
            fail($sformatf("%s: copies read %b after the flip", site_name(slot_sites[index]), bits
                 ));
        end
      end

      // CORRECTED
      @(negedge clk);
      foreach (slot_sites[index]) begin
        if (site_copies_agree(slot_sites[index])) corrections_seen++;
        else
          fail($sformatf(
               "%s: copies still differ a clock after the flip", site_name(slot_sites[index])));
      end
    end
  endtask

  // TEST
  bit          triggering;
  int unsigned trigger_tag;
  int unsigned triggers_before;
  int unsigned words_before;
  int unsigned waited;

  always @(negedge clk) begin
    if (triggering && frames.size() == 0) begin
      trigger(5'(trigger_tag));
      trigger_tag++;
    end
  end

  initial begin
    inject   = $test$plusargs("inject");
    run_name = inject ? "upset" : "golden";
    if (!$value$plusargs("trace=%s", trace_path)) $fatal(1, "no trace file, pass +trace=FILE");
    trace_file = $fopen(trace_path, inject ? "r" : "w");
    if (trace_file == 0) $fatal(1, "cannot open %s", trace_path);
    $display("gate_upset: %0d groups, %0d columns, %s run", SITES, CORE_COLS, run_name);

    // RESET AND LOCK
    repeat (RESET_CLOCKS) @(negedge clk);
    #0.3 rst_n = 1'b1;
    tracing = 1'b1;
    repeat (SYNC_FRAMES) frames.push_back({SYNC, SYNC_DATA});
    write_reg(REG_LATENCY, 16'(LATENCY));
    addresses.delete();
    addresses.push_back(REG_STATUS);
    addresses.push_back(REG_LATENCY);
    addresses.push_back(REG_SEU_REGS);
    addresses.push_back(REG_SEU_LOGIC);
    read_regs();
    if (readback_data[REG_STATUS][0] !== 1'b1) fail("command decoder not locked");
    if (readback_data[REG_LATENCY] !== 16'(LATENCY))
      fail($sformatf("latency reads %h", readback_data[REG_LATENCY]));
    if (readback_data[REG_SEU_REGS] !== 16'd0 || readback_data[REG_SEU_LOGIC] !== 16'd0)
      fail("SEU counters not zero after reset");

    // TRAFFIC, WITH THE UPSETS IN ITS MIDDLE
    triggering = 1'b1;
    waited = 0;
    while (triggers_seen < 4 && waited < READ_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    triggers_before = triggers_seen;
    words_before = words_moved;
    $display("gate_upset: flips start on clock %0d", clocks);
    flip_all_sites();
    $display("gate_upset: flips end on clock %0d", clocks);
    if (triggers_seen == triggers_before || words_moved == words_before)
      fail($sformatf(
           "no traffic while flipping: %0d triggers, %0d words",
           triggers_seen - triggers_before,
           words_moved - words_before
           ));
    repeat (200) @(negedge clk);
    triggering = 1'b0;

    // DRAIN
    waited = 0;
    while ((frames.size() > 0 || !columns_idle()) && waited < DRAIN_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    if (!columns_idle()) fail("column words still waiting after the drain");
    repeat (400) @(negedge clk);

    // COUNTERS
    // The readback blocks of the counters differ between the runs, so the
    // comparison of outputs ends here.
    tracing = 1'b0;
    addresses.delete();
    addresses.push_back(REG_SEU_REGS);
    addresses.push_back(REG_SEU_LOGIC);
    read_regs();
    if (readback_data[REG_SEU_REGS] !== 16'(inject ? register_file_flips : 0))
      fail($sformatf(
           "SEU_REGS reads %0d, expected %0d",
           readback_data[REG_SEU_REGS],
           inject ? register_file_flips : 0
           ));
    if (readback_data[REG_SEU_LOGIC] !== 16'(inject ? logic_slots : 0))
      fail($sformatf(
           "SEU_LOGIC reads %0d, expected %0d",
           readback_data[REG_SEU_LOGIC],
           inject ? logic_slots : 0
           ));

    // SUMMARY
    if (inject) begin
      if (sites_flipped != SITES || upsets_seen != SITES)
        fail($sformatf("%0d of %0d upsets stored", upsets_seen, SITES));
      if (traced_clocks == 0) fail("no clock compared with the golden run");
      if ($fgets(line, trace_file) != 0) fail("golden trace holds more clocks than this run");
    end
    if (corrections_seen != SITES)
      fail($sformatf("%0d of %0d groups agree after the flip", corrections_seen, SITES));
    $display("gate_upset: %0d triggers, %0d column words, %0d clocks compared, %0d differing",
             triggers_seen, words_moved, traced_clocks, trace_mismatches);
    $display("gate_upset: %0d upsets stored, %0d corrected, SEU_REGS %0d, SEU_LOGIC %0d",
             upsets_seen, corrections_seen, readback_data[REG_SEU_REGS],
             readback_data[REG_SEU_LOGIC]);
    $fclose(trace_file);
    if (errors == 0) begin
      $display("gate_upset %s: 1 passed, 0 failed", run_name);
    end else begin
      $display("gate_upset %s: 0 passed, 1 failed (%0d errors)", run_name, errors);
    end
    $finish;
  end

endmodule
