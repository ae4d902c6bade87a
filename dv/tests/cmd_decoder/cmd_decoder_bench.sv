// Decoder harness that drives run segments on the crossing strobe and checks every clock against the model.
`timescale 1ns / 1ps

module cmd_decoder_bench #(
    parameter string SUITE = "directed"
);
  import omr_pkg::*;
  import omr_symbols_pkg::*;
  import cmd_tb_pkg::*;

  localparam int PHASES_PER_CROSSING = 8;
  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam int MAX_ERRORS = 20;
  localparam int TMR_TARGETS = 8;

  // DUT
  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      bx_strobe = 1'b0;
  logic     [           3:0] nibble = '0;
  logic     [ CHIP_ID_W-1:0] chip_id = '0;
  logic     [           3:0] lock_syncs = 4'd1;
  logic     [           3:0] unlock_invalids = 4'd1;
  logic                      trigger_valid;
  logic     [ PATTERN_W-1:0] trigger_pattern;
  logic     [TRIG_TAG_W-1:0] trigger_tag;
  logic                      ecr;
  logic                      bcr;
  logic                      cal;
  reg_req_t                  reg_req;
  logic                      locked;
  logic                      invalid;
  logic                      protocol;
  logic                      trig_lost;
  logic                      seu;
  cmd_out_t                  observed;

  always #5 clk = ~clk;

  omr_cmd_decoder u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .bx_strobe_i      (bx_strobe),
      .nibble_i         (nibble),
      .chip_id_i        (chip_id),
      .lock_syncs_i     (lock_syncs),
      .unlock_invalids_i(unlock_invalids),
      .trigger_valid_o  (trigger_valid),
      .trigger_pattern_o(trigger_pattern),
      .trigger_tag_o    (trigger_tag),
      .ecr_o            (ecr),
      .bcr_o            (bcr),
      .cal_o            (cal),
      .reg_req_o        (reg_req),
      .locked_o         (locked),
      .invalid_o        (invalid),
      .protocol_o       (protocol),
      .trig_lost_o      (trig_lost),
      .seu_o            (seu)
  );

  assign observed = {
    trigger_valid,
    trigger_pattern,
    trigger_tag,
    ecr,
    bcr,
    cal,
    reg_req,
    invalid,
    protocol,
    trig_lost
  };

  // CHECKS
  int unsigned checks = 0;
  int unsigned errors = 0;
  string       test_name = "";

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("FAIL [%s] %s", test_name, what);
      if (errors >= MAX_ERRORS) $fatal(1, "too many failures");
    end
  endfunction

  // WATCHDOG
  longint unsigned cycles = 0;
  longint unsigned cycles_at_test = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles - cycles_at_test > WATCHDOG_CYCLES) $fatal(1, "watchdog expired in %s", test_name);
  end

  // UPSETS
  int unsigned upsets = 0;
  int unsigned upsets_per_target[TMR_TARGETS];

  // A released copy keeps the flipped value until the next clock edge scrubs it
  `define CMD_TB_UPSET(INST, COPY, WIDTH) \
    begin \
      logic [WIDTH-1:0] flipped; \
      flipped = u_dut.INST.COPY ^ WIDTH'(mask); \
      force u_dut.INST.COPY = flipped; \
      #1; \
      release u_dut.INST.COPY; \
      #1; \
      check(u_dut.INST.COPY == flipped, $sformatf("upset of %s not held", `"INST`")); \
      check(seu === 1'b1, $sformatf("seu_o low after upset of %s", `"INST`")); \
      @(posedge clk); \
      #1; \
      check(u_dut.INST.copy_a_q == u_dut.INST.copy_b_q && u_dut.INST.copy_b_q == u_dut.INST.copy_c_q, \
            $sformatf("%s not scrubbed", `"INST`")); \
      check(seu === 1'b0, $sformatf("seu_o high after scrubbing %s", `"INST`")); \
    end

  `define CMD_TB_UPSET_TARGET(INST, WIDTH) \
    begin \
      mask = $urandom_range(1, (1 << WIDTH) - 1); \
      case (copy) \
        0: `CMD_TB_UPSET(INST, u_copy_a.value_q, WIDTH) \
        1: `CMD_TB_UPSET(INST, u_copy_b.value_q, WIDTH) \
        default: `CMD_TB_UPSET(INST, u_copy_c.value_q, WIDTH) \
      endcase \
    end

  task automatic upset(int target, int copy);
    int unsigned mask;
    case (target)
      0: `CMD_TB_UPSET_TARGET(u_tmr_step, 1)
      1: `CMD_TB_UPSET_TARGET(u_tmr_locked, 1)
      2: `CMD_TB_UPSET_TARGET(u_tmr_phase, 2)
      3: `CMD_TB_UPSET_TARGET(u_tmr_offset, 2)
      4: `CMD_TB_UPSET_TARGET(u_tmr_sync_count, 4)
      5: `CMD_TB_UPSET_TARGET(u_tmr_invalid_run, 4)
      6: `CMD_TB_UPSET_TARGET(u_tmr_pending, 15)
      default: `CMD_TB_UPSET_TARGET(u_tmr_progress, 21)
    endcase
    upsets++;
    upsets_per_target[target]++;
  endtask

  // SEGMENT DRIVER
  // seen[x] and seen_locked[x] hold what the DUT showed for the decision of crossing x
  cmd_out_t seen       [$];
  bit       seen_locked[$];

  task automatic check_quiet(string when);
    check(observed == '0 && locked == 1'b0 && seu == 1'b0, $sformatf(
          "outputs not quiet %s: %s locked=%0b seu=%0b", when, describe(observed), locked, seu));
  endtask

  task automatic check_outputs(cmd_segment seg, cmd_model model, int crossing, int phase);
    cmd_out_t expected;
    int       count;
    int       prior;
    bit       expected_locked;
    count    = seg.nibbles.size();
    expected = '0;
    if (phase == 1 && crossing >= 1 && crossing - 1 < count) expected = model.events[crossing-1];
    prior           = (phase >= 1) ? crossing - 1 : crossing - 2;
    expected_locked = 1'b0;
    if (prior >= 0) expected_locked = model.locked_after[(prior<count)?prior : count-1];
    check(observed == expected, $sformatf(
          "crossing %0d phase %0d: expected %s, observed %s",
          crossing,
          phase,
          describe(
              expected
          ),
          describe(
              observed
          )
          ));
    check(locked == expected_locked, $sformatf(
          "crossing %0d phase %0d: locked_o %0b, expected %0b",
          crossing,
          phase,
          locked,
          expected_locked
          ));
    check(seu == 1'b0, $sformatf("crossing %0d phase %0d: seu_o without upset", crossing, phase));
    if (phase == 1 && crossing >= 1 && crossing - 1 < count) begin
      seen.push_back(observed);
      seen_locked.push_back(locked);
    end
  endtask

  // One driver process runs every segment. Verilator inlines tasks at each
  // call, and the tests hand over segments from many places.
  cmd_segment job;
  cmd_model   job_model;
  event       job_done;

  task automatic run_segment(cmd_segment seg, output cmd_model model);
    job = seg;
    @(job_done);
    model = job_model;
  endtask

  task automatic drive_segment(cmd_segment seg);
    cmd_model model;
    int       count;
    int       cycle;
    int       crossing;
    int       phase;
    count = seg.nibbles.size();
    model = new(seg.cfg);
    model.run(seg.nibbles);
    job_model = model;
    seen.delete();
    seen_locked.delete();

    // Reset, with noise on the inputs
    @(negedge clk);
    rst_n           = 1'b0;
    chip_id         = CHIP_ID_W'(seg.cfg.chip_id);
    lock_syncs      = 4'(seg.cfg.lock_syncs);
    unlock_invalids = 4'(seg.cfg.unlock_invalids);
    repeat (seg.reset_cycles) begin
      bx_strobe = 1'($urandom);
      nibble    = 4'($urandom);
      @(negedge clk);
      check_quiet("in reset");
    end
    rst_n = 1'b1;

    cycle = seg.start_phase;
    forever begin
      crossing  = cycle / PHASES_PER_CROSSING;
      phase     = cycle % PHASES_PER_CROSSING;
      bx_strobe = (phase == PHASES_PER_CROSSING - 1) && (crossing < count);
      nibble    = (crossing < count) ? seg.nibbles[crossing] : 4'($urandom);
      foreach (seg.upset_cycles[i]) begin
        if (seg.upset_cycles[i] == cycle) upset(seg.upset_targets[i], seg.upset_copies[i]);
      end

      @(negedge clk);
      cycle++;
      crossing = cycle / PHASES_PER_CROSSING;
      phase    = cycle % PHASES_PER_CROSSING;
      check_outputs(seg, model, crossing, phase);
      if (crossing == seg.cut_crossing && phase == seg.cut_phase) begin
        rst_n = 1'b0;
        break;
      end
      if (crossing >= count + 2) break;
    end
  endtask

  initial begin : driver
    forever begin
      wait (job != null);
      drive_segment(job);
      job = null;
      ->job_done;
    end
  end

  // RESULT HELPERS
  function automatic int count_seen(int field);
    int total;
    total = 0;
    foreach (seen[x]) begin
      case (field)
        0: total += seen[x].invalid;
        1: total += seen[x].protocol;
        2: total += seen[x].trig_lost;
        default: total += is_command(seen[x]);
      endcase
    end
    return total;
  endfunction

  // The DUT commands must equal the selected intents, in order
  function automatic void check_exact(cmd_source source, int chip, string what);
    cmd_out_t wanted[$];
    cmd_out_t got   [$];
    foreach (source.intents[i]) begin
      if (intent_selected(source.intents[i], chip))
        wanted.push_back(intent_output(source.intents[i]));
    end
    foreach (seen[x]) if (is_command(seen[x])) got.push_back(seen[x]);
    check(got.size() == wanted.size(), $sformatf(
          "%s: %0d commands executed, %0d intended", what, got.size(), wanted.size()));
    foreach (got[i]) begin
      if (i < wanted.size()) begin
        check(got[i] == wanted[i], $sformatf(
              "%s: command %0d is %s, intended %s", what, i, describe(got[i]), describe(wanted[i])
              ));
      end
    end
  endfunction

  // Every DUT command must be a selected intent, in order, though some may be missing
  function automatic void check_safe(cmd_source source, int chip, string what);
    int next;
    bit found;
    next = 0;
    foreach (seen[x]) begin
      if (is_command(seen[x])) begin
        found = 1'b0;
        while (next < source.intents.size() && !found) begin
          if (intent_selected(
                  source.intents[next], chip
              ) && intent_output(
                  source.intents[next]
              ) == seen[x]) begin
            found = 1'b1;
          end
          next++;
        end
        check(found, $sformatf(
              "%s: unintended command %s in crossing %0d", what, describe(seen[x]), x));
      end
    end
  endfunction

  function automatic int first_lock(int from);
    if (from < 0) return -1;
    for (int x = from; x < seen_locked.size(); x++) if (seen_locked[x]) return x;
    return -1;
  endfunction

  function automatic int first_unlock(int from);
    if (from < 0) return -1;
    for (int x = from; x < seen_locked.size(); x++) if (!seen_locked[x]) return x;
    return -1;
  endfunction

  // The k-th command from the end that the DUT executed
  function automatic cmd_out_t command_from_end(int k);
    int found;
    found = 0;
    for (int x = seen.size() - 1; x >= 0; x--) begin
      if (is_command(seen[x])) begin
        if (found == k) return seen[x];
        found++;
      end
    end
    return '0;
  endfunction

  function automatic cmd_cfg_t make_cfg(int lock, int unlock, int chip);
    cmd_cfg_t cfg;
    cfg.lock_syncs      = lock;
    cfg.unlock_invalids = unlock;
    cfg.chip_id         = chip;
    return cfg;
  endfunction

  function automatic int effective(int value);
    return (value == 0) ? 1 : value;
  endfunction

  function automatic cmd_segment make_segment(cmd_source source, cmd_cfg_t cfg);
    cmd_segment seg;
    seg = new(cfg);
    source.pack(seg.nibbles);
    return seg;
  endfunction

  task automatic begin_test(string name);
    test_name      = name;
    cycles_at_test = cycles;
  endtask

  // DIRECTED TESTS
  task automatic test_lock_offsets();
    begin_test("lock_offsets");
    for (int variant = 0; variant < 3; variant++) begin
      for (int offset = 0; offset < FRAME_BITS; offset++) begin
        cmd_source  source;
        cmd_segment seg;
        cmd_model   model;
        cmd_cfg_t   cfg;
        int         lock;
        int         lock_end;
        cfg    = make_cfg((variant == 2) ? 15 : (offset + variant) % 5, 4, offset % 8);
        lock   = effective(cfg.lock_syncs);
        source = new();
        // Start inside a sync frame or inside random bits
        if (variant == 1) source.junk(offset);
        else
          for (int i = FRAME_BITS - offset; i < FRAME_BITS; i++)
          source.bits.push_back(FRAME_SYNC[15-i]);
        source.sync(lock);
        lock_end = source.bits.size() - 1;
        source.trigger($urandom_range(1, 15), $urandom_range(0, 31));
        source.write_reg(chip_value(1, 0), $urandom_range(0, 255), $urandom_range(0, 65535));
        source.read_reg(chip_value(0, cfg.chip_id), $urandom_range(0, 255));
        source.cal(chip_value(0, cfg.chip_id));
        source.ecr($urandom_range(0, 31));
        source.bcr($urandom_range(0, 31));
        source.idle();
        source.sync();
        source.trigger($urandom_range(1, 15), $urandom_range(0, 31));
        seg = make_segment(source, cfg);
        run_segment(seg, model);
        check(first_lock(0) == lock_end / NIBBLE_BITS, $sformatf(
              "offset %0d: locked in crossing %0d, expected %0d",
              offset,
              first_lock(
                  0
              ),
              lock_end / NIBBLE_BITS
              ));
        check(first_unlock(first_lock(0)) < 0, $sformatf("offset %0d: lock dropped", offset));
        check_exact(source, cfg.chip_id, $sformatf("offset %0d", offset));
      end
    end
  endtask

  task automatic test_frame_types();
    begin_test("frame_types");
    for (int chip = 0; chip < 8; chip++) begin
      cmd_source  source;
      cmd_segment seg;
      cmd_model   model;
      cmd_cfg_t   cfg;
      cfg    = make_cfg(2, 4, chip);
      source = new();
      source.sync(3);
      for (int pattern = 1; pattern <= TRIGGER_TYPES; pattern++) begin
        source.trigger(pattern, $urandom_range(0, 31));
      end
      for (int tag = 0; tag < DATA_VALUES; tag++) source.trigger($urandom_range(1, 15), tag);
      for (int value = 0; value < DATA_VALUES; value += 5) begin
        source.ecr(value);
        source.bcr(value);
      end
      for (int broadcast = 0; broadcast < 2; broadcast++) begin
        for (int target = 0; target < 8; target++) begin
          source.cal(chip_value(1'(broadcast), target));
          source.write_reg(chip_value(1'(broadcast), target), $urandom_range(0, 255),
                           $urandom_range(0, 65535));
          source.read_reg(chip_value(1'(broadcast), target), $urandom_range(0, 255));
          source.idle();
          source.sync();
        end
      end
      seg = make_segment(source, cfg);
      run_segment(seg, model);
      check_exact(source, chip, $sformatf("chip %0d", chip));
      check(count_seen(0) == 0 && count_seen(1) == 0, $sformatf("chip %0d: error pulses", chip));
    end

    // Every byte value in every DATA position
    begin
      cmd_source  source;
      cmd_segment seg;
      cmd_model   model;
      cmd_cfg_t   cfg;
      cfg    = make_cfg(1, 1, 6);
      source = new();
      source.sync(1);
      for (int value = 0; value < 256; value++) begin
        source.write_reg(chip_value(1, 0), value, ((255 - value) << 8) | value);
        source.read_reg(chip_value(0, 6), value);
      end
      seg = make_segment(source, cfg);
      run_segment(seg, model);
      check_exact(source, cfg.chip_id, "all bytes");
    end
  endtask

  task automatic test_invalid_frames();
    cmd_source        source;
    cmd_segment       seg;
    cmd_model         model;
    cmd_cfg_t         cfg;
    int               want_invalid;
    int               want_lost;
    int               want_protocol;
    logic       [7:0] weight_three;
    begin_test("invalid_frames");
    cfg           = make_cfg(2, 15, 3);
    source        = new();
    want_invalid  = 0;
    want_lost     = 0;
    want_protocol = 0;
    source.sync(3);

    // Unassigned type symbols also drop the frame before them
    for (int index = ASSIGNED_TYPES; index < 35; index++) begin
      source.idle();
      source.frame(TYPE_SYMBOL[index], DATA_SYMBOL[0]);
      source.idle();
      want_invalid += 2;
    end
    for (int i = 0; i < 8; i++) begin
      weight_three = 8'h07 << i % 6;
      source.idle();
      source.frame(weight_three, DATA_SYMBOL[3]);
      source.idle();
      source.frame(TYPE_SYMBOL[$urandom_range(0, 29)] ^ (8'h01 << i), DATA_SYMBOL[3]);
      source.idle();
      want_invalid += 4;
    end

    // Data symbols that do not fit their type
    for (int pattern = 1; pattern <= TRIGGER_TYPES; pattern++) begin
      source.frame(TYPE_SYMBOL[pattern-1], DATA_SYMBOL[VALUE_SYNC+pattern%3]);
      source.frame(TYPE_SYMBOL[pattern-1], TYPE_SYMBOL[pattern]);
      source.frame(TYPE_SYMBOL[pattern-1], 8'hFF);
      source.idle();
      want_invalid += 3;
      want_lost += 3;
    end
    source.frame(SYM_SYNC, SYM_IDLE_DATA);
    source.frame(SYM_SYNC, DATA_SYMBOL[0]);
    source.frame(SYM_IDLE, SYM_SYNC_DATA);
    source.frame(SYM_IDLE, DATA_SYMBOL[34]);
    source.frame(SYM_ECR, SYM_SYNC_DATA);
    source.frame(SYM_BCR, DATA_SYMBOL[34]);
    source.frame(SYM_BCR, SYM_IDLE_DATA);
    source.frame(SYM_CAL, DATA_SYMBOL[chip_value(0, 3)|1]);
    source.frame(SYM_WRREG, DATA_SYMBOL[chip_value(1, 0)|1]);
    source.frame(SYM_RDREG, DATA_SYMBOL[chip_value(0, 3)|1]);
    source.frame(SYM_DATA_0, SYM_SYNC_DATA);
    source.frame(SYM_DATA_7, DATA_SYMBOL[34]);
    source.frame(SYM_DATA_3, SYM_ECR);
    want_invalid += 13;
    source.idle();

    // An invalid frame ends a register write, so the rest of it is stray
    source.wrreg(chip_value(0, 3));
    source.data(8'h12);
    source.frame(SYM_TRIGGER_4, SYM_IDLE_DATA);
    source.data(8'h34);
    source.data(8'h56);
    want_invalid += 1;
    want_lost += 1;
    want_protocol += 2;
    source.idle();
    source.trigger(5, 17);
    source.idle();

    seg = make_segment(source, cfg);
    run_segment(seg, model);
    check(count_seen(0) == want_invalid, $sformatf(
          "%0d invalid pulses, expected %0d", count_seen(0), want_invalid));
    check(count_seen(2) == want_lost, $sformatf(
          "%0d trig_lost pulses, expected %0d", count_seen(2), want_lost));
    check(count_seen(1) == want_protocol, $sformatf(
          "%0d protocol pulses, expected %0d", count_seen(1), want_protocol));
    check(first_unlock(first_lock(0)) < 0, "lock dropped");
    check_exact(source, cfg.chip_id, "invalid frames");
  endtask

  task automatic test_protocol();
    cmd_source  source;
    cmd_segment seg;
    cmd_model   model;
    cmd_cfg_t   cfg;
    int         ours;
    int         other;
    begin_test("protocol");
    cfg    = make_cfg(2, 4, 5);
    ours   = chip_value(0, 5);
    other  = chip_value(0, 2);
    source = new();
    source.sync(3);

    // Header abandoning a write, then a complete write
    source.wrreg(ours);
    source.data(8'hA1);
    source.write_reg(ours, 8'h03, 16'hBEEF);
    // Read abandoned by a write
    source.rdreg(ours);
    source.write_reg(chip_value(1, 0), 8'h04, 16'h0002);
    // Write abandoned by a read after two bytes
    source.wrreg(ours);
    source.data(8'h05);
    source.data(8'h06);
    source.read_reg(ours, 8'h25);
    // Stray DATA frames
    source.data(8'h77);
    source.idle();
    source.data(8'h78);
    // Write to another chip, followed through and then a stray frame
    source.write_reg(other, 8'h01, 16'h1234);
    source.data(8'h79);
    // A header for another chip abandons ours
    source.wrreg(ours);
    source.data(8'h00);
    source.write_reg(other, 8'h02, 16'h5678);
    source.read_reg(other, 8'h20);
    source.read_reg(ours, 8'h21);
    source.idle();

    seg = make_segment(source, cfg);
    run_segment(seg, model);
    check(count_seen(1) == 7, $sformatf("%0d protocol pulses, expected 7", count_seen(1)));
    check(count_seen(0) == 0, "invalid pulses");
    check_exact(source, cfg.chip_id, "protocol");
  endtask

  task automatic test_interleave();
    cmd_source  source;
    cmd_segment seg;
    cmd_model   model;
    cmd_cfg_t   cfg;
    int         chip;
    int         addr;
    int         value;
    begin_test("interleave");
    cfg    = make_cfg(3, 2, 2);
    source = new();
    source.sync(4);
    for (int command = 0; command < 200; command++) begin
      case ($urandom_range(
          0, 2
      ))
        0: chip = chip_value(0, cfg.chip_id);
        1: chip = chip_value(1, $urandom_range(0, 7));
        default: chip = chip_value(0, $urandom_range(0, 7));
      endcase
      addr  = $urandom_range(0, 255);
      value = $urandom_range(0, 65535);
      if (command % 3 == 2) begin
        source.rdreg(chip);
        repeat ($urandom_range(0, 3)) source.filler();
        source.data(addr);
        source.intend(INTENT_READ, .chip(chip), .addr(addr));
      end else begin
        source.wrreg(chip);
        repeat ($urandom_range(0, 3)) source.filler();
        source.data(addr);
        repeat ($urandom_range(0, 3)) source.filler();
        source.data(value >> 8);
        repeat ($urandom_range(0, 3)) source.filler();
        source.data(value & 8'hFF);
        source.intend(INTENT_WRITE, .chip(chip), .addr(addr), .data(value));
      end
      repeat ($urandom_range(0, 2)) source.filler();
    end
    seg = make_segment(source, cfg);
    run_segment(seg, model);
    check(count_seen(0) == 0 && count_seen(1) == 0, "error pulses");
    check_exact(source, cfg.chip_id, "interleave");
  endtask

  // Runs of sync frames one short of the lock, broken by another frame or a shift
  task automatic test_lock_in_a_row();
    begin_test("lock_in_a_row");
    for (int lock = 2; lock <= 5; lock++) begin
      for (int shift = 0; shift < NIBBLE_BITS; shift++) begin
        cmd_source  source;
        cmd_segment seg;
        cmd_model   model;
        cmd_cfg_t   cfg;
        int         lock_end;
        cfg    = make_cfg(lock, 2, 6);
        source = new();
        repeat (3) begin
          source.sync(lock - 1);
          source.idle();
        end
        source.sync(lock - 1);
        if (shift == 0) source.trigger(1, 1);
        else source.junk(shift);
        source.sync(lock - 1);
        source.ecr(3);
        source.sync(lock);
        lock_end = source.bits.size() - 1;
        source.trigger(12, 30);
        source.cal(chip_value(0, 6));
        seg = make_segment(source, cfg);
        run_segment(seg, model);
        check(first_lock(0) == lock_end / NIBBLE_BITS, $sformatf(
              "lock %0d shift %0d: locked in crossing %0d, expected %0d",
              lock,
              shift,
              first_lock(
                  0
              ),
              lock_end / NIBBLE_BITS
              ));
        check(command_from_end(0) == intent_output(source.intents[source.intents.size()-1]
              ) && command_from_end(1) == intent_output(source.intents[source.intents.size()-2]),
              $sformatf("lock %0d shift %0d: commands after the lock missing", lock, shift));
      end
    end
  endtask

  // A sync frame that ends one to three bits after the decision that drops lock
  task automatic test_relock_same_nibble();
    begin_test("relock_same_nibble");
    for (int lock = 1; lock <= 2; lock++) begin
      for (int shift = 1; shift < NIBBLE_BITS; shift++) begin
        cmd_source  source;
        cmd_segment seg;
        cmd_model   model;
        cmd_cfg_t   cfg;
        int         decision_bit;
        cfg    = make_cfg(lock, 1, 0);
        source = new();
        // Frames end on the first bit of a nibble, so the nibble has room after a decision
        source.junk(1);
        source.sync(lock);
        source.trigger(7, 7);
        source.symbol(SYM_IDLE);
        source.junk(shift);
        decision_bit = source.bits.size() + 15 - shift;
        source.sync(lock + 1);
        source.trigger(9, 21);
        source.write_reg(chip_value(1, 0), 8'h08, 16'h0042);
        seg = make_segment(source, cfg);
        run_segment(seg, model);
        check(seen[decision_bit/NIBBLE_BITS].invalid, $sformatf(
              "shift %0d: damaged idle frame not dropped", shift));
        if (lock == 1) begin
          check(first_unlock(first_lock(0)) < 0, $sformatf("shift %0d: lock dropped", shift));
        end
        check(command_from_end(0) == intent_output(source.intents[2]) && command_from_end(1
              ) == intent_output(source.intents[1]), $sformatf(
              "shift %0d: commands after the relock missing", shift));
      end
    end
  endtask

  // One-bit slips in a trigger frame and in the four frames of a register write
  task automatic test_slips();
    begin_test("slips");
    for (int write = 0; write < 2; write++) begin
      for (int position = 0; position < (write ? 4 : 1) * FRAME_BITS; position++) begin
        for (int repeated = 0; repeated < 2; repeated++) begin
          cmd_source  source;
          cmd_segment seg;
          cmd_model   model;
          cmd_cfg_t   cfg;
          int         start;
          int         slip_crossing;
          int         unlock_at;
          string      what;
          cfg    = make_cfg(2, 3, 1);
          source = new();
          source.sync(3);
          source.trigger($urandom_range(1, 15), $urandom_range(0, 31));
          source.idle();
          start = source.bits.size();
          if (write)
            source.write_reg(chip_value(0, 1), $urandom_range(0, 255), $urandom_range(0, 65535));
          else source.trigger($urandom_range(1, 15), $urandom_range(0, 31));
          source.trigger($urandom_range(1, 15), $urandom_range(0, 31));
          source.idle();
          source.sync(effective(cfg.lock_syncs) + effective(cfg.unlock_invalids) + 2);
          source.trigger($urandom_range(1, 15), $urandom_range(0, 31));
          source.write_reg(chip_value(1, 0), $urandom_range(0, 255), $urandom_range(0, 65535));
          if (repeated) source.slip_repeat(start + position);
          else source.slip_drop(start + position);
          slip_crossing = (start + position) / NIBBLE_BITS;
          what = $sformatf(
              "%s bit %0d %s",
              write ? "write" : "trigger",
              position,
              repeated ? "repeated" : "dropped"
          );

          seg = make_segment(source, cfg);
          run_segment(seg, model);
          check_safe(source, cfg.chip_id, what);
          unlock_at = first_unlock(slip_crossing);
          check(unlock_at >= 0, {what, ": lock not lost"});
          check(unlock_at >= 0 && first_lock(unlock_at) >= 0, {what, ": lock not regained"});
          check(count_seen(0) >= 1, {what, ": no frame counted invalid"});
          // The commands after the relock come through
          check(command_from_end(0) == intent_output(source.intents[source.intents.size()-1]
                ) && command_from_end(1) == intent_output(source.intents[source.intents.size()-2]),
                {what, ": commands after the relock missing"});
        end
      end
    end
  endtask

  // Single bit flips in a trigger frame that follows another trigger
  task automatic test_flips();
    begin_test("flips");
    for (int position = 0; position < FRAME_BITS; position++) begin
      cmd_source  source;
      cmd_source  wanted;
      cmd_segment seg;
      cmd_model   model;
      cmd_cfg_t   cfg;
      int         start;
      int         tags    [4];
      int         patterns[4];
      for (int i = 0; i < 4; i++) begin
        tags[i]     = $urandom_range(0, 31);
        patterns[i] = $urandom_range(1, 15);
      end
      cfg    = make_cfg(2, 4, 0);
      source = new();
      source.sync(3);
      source.trigger(patterns[0], tags[0]);
      source.idle();
      source.trigger(patterns[1], tags[1]);
      start = source.bits.size();
      source.trigger(patterns[2], tags[2]);
      source.trigger(patterns[3], tags[3]);
      source.idle(2);
      source.flip(start + position);

      // A damaged type symbol also costs the trigger before it
      wanted = new();
      wanted.trigger(patterns[0], tags[0]);
      if (position >= 8) wanted.trigger(patterns[1], tags[1]);
      wanted.trigger(patterns[3], tags[3]);

      seg = make_segment(source, cfg);
      run_segment(seg, model);
      check_exact(wanted, cfg.chip_id, $sformatf("flip %0d", position));
      check(count_seen(0) == ((position < 8) ? 2 : 1), $sformatf(
            "flip %0d: %0d invalid pulses", position, count_seen(0)));
      check(count_seen(2) == 1, $sformatf("flip %0d: %0d trig_lost pulses", position, count_seen(2)
            ));
      check(first_unlock(first_lock(0)) < 0, $sformatf("flip %0d: lock dropped", position));
    end
  endtask

  // Slips inside a data symbol that give another valid data symbol
  task automatic test_prefix_slips();
    int cases;
    begin_test("prefix_slips");
    cases = 0;
    for (int write = 0; write < 2; write++) begin
      for (int value = 0; value < DATA_VALUES; value++) begin
        for (int position = 0; position < 8; position++) begin
          for (int mode = 0; mode < 3; mode++) begin
            logic       [7:0] symbol;
            logic       [7:0] damaged;
            int               next_bit;
            int               written;
            int               damaged_value;
            cmd_source        source;
            cmd_source        wanted;
            cmd_segment       seg;
            cmd_model         model;
            cmd_cfg_t         cfg;
            int               end_bit;
            int               decision;
            int               pattern;
            int               addr;
            int               high;
            string            what;

            // Modes: drop with a following 0, drop with a following 1, repeat
            symbol   = DATA_SYMBOL[value];
            next_bit = mode;
            damaged  = '0;
            written  = 0;
            for (int i = 0; i < 8; i++) begin
              if (mode < 2 && i == position) continue;
              if (written < 8) damaged[7-written] = symbol[7-i];
              written++;
              if (mode == 2 && i == position && written < 8) begin
                damaged[7-written] = symbol[7-i];
                written++;
              end
            end
            if (mode < 2) damaged[0] = 1'(next_bit);
            damaged_value = data_index(damaged);
            if (damaged_value < 0 || damaged_value >= DATA_VALUES || damaged == symbol) continue;
            cases++;

            what = $sformatf("%s value %0d bit %0d mode %0d", write ? "write" : "trigger", value,
                             position, mode);
            pattern = $urandom_range(1, 15);
            addr = $urandom_range(0, 255);
            high = $urandom_range(0, 255);
            cfg = make_cfg(2, 3, 4);
            source = new();
            wanted = new();
            source.sync(3);
            source.idle();
            if (write) begin
              source.write_reg(chip_value(0, 4), addr, (high << 8) | value);
            end else begin
              source.trigger(pattern, value);
            end
            end_bit = source.bits.size() - 1;
            // The frame after starts with the bit that enters the damaged symbol
            if (next_bit == 1) source.frame(SYM_DATA_0, DATA_SYMBOL[0]);
            else source.sync();
            source.idle(4);
            if (mode == 2) source.slip_repeat(end_bit - 7 + position);
            else source.slip_drop(end_bit - 7 + position);

            seg = make_segment(source, cfg);
            run_segment(seg, model);
            decision = (end_bit + 8) / NIBBLE_BITS;
            check(decision < seen.size() && seen[decision].invalid == 1'b1, {
                  what, ": damaged frame not dropped"});
            check(decision < seen.size() && seen[decision].trig_lost == 1'(!write), {
                  what, ": trig_lost wrong"});
            check_exact(wanted, cfg.chip_id, what);
          end
        end
      end
    end
    check(cases > 20, $sformatf("only %0d prefix cases", cases));
    $display("prefix slip cases: %0d", cases);
  endtask

  // Upsets in every copy of every triplicated register under traffic
  task automatic test_upsets();
    cmd_source  source;
    cmd_segment seg;
    cmd_model   model;
    cmd_cfg_t   cfg;
    int         count;
    int         slip;
    begin_test("upsets");
    cfg    = make_cfg(3, 3, 3);
    source = new();
    source.sync(4);
    for (int command = 0; command < 120; command++) begin
      source.wrreg(chip_value(0, 3));
      source.filler();
      source.data($urandom_range(0, 255));
      source.filler();
      source.data($urandom_range(0, 255));
      source.data($urandom_range(0, 255));
      source.filler();
      source.read_reg(chip_value(1, 0), $urandom_range(0, 255));
      if (command == 60) begin
        slip = source.bits.size() + 5;
        source.idle(4);
        source.sync(6);
      end
      if (command % 10 == 3) source.frame(8'hFF, 8'h00);
    end
    source.slip_drop(slip);
    seg   = make_segment(source, cfg);
    count = seg.nibbles.size();
    // One upset per clock at most, dense early to catch the search and the first lock
    for (int i = 0; i < 300; i++) begin
      if (i < 40) begin
        seg.upset_cycles.push_back(i * PHASES_PER_CROSSING + $urandom_range(0, 7));
      end else begin
        seg.upset_cycles.push_back(
            40 * PHASES_PER_CROSSING + (i - 40) * (count - 40) * 
                                   PHASES_PER_CROSSING / 260 + $urandom_range(
            0, 7));
      end
      seg.upset_targets.push_back(i % TMR_TARGETS);
      seg.upset_copies.push_back((i / TMR_TARGETS) % 3);
    end
    for (int i = 0; i < TMR_TARGETS; i++) upsets_per_target[i] = 0;
    upsets = 0;
    run_segment(seg, model);
    check(upsets == 300, $sformatf("%0d upsets injected", upsets));
    for (int i = 0; i < TMR_TARGETS; i++) begin
      check(upsets_per_target[i] >= 36, $sformatf(
            "target %0d upset %0d times", i, upsets_per_target[i]));
    end
    check(model.lock_count >= 2 && model.unlock_count >= 1, "no relock under upsets");
  endtask

  // Reset in the middle of a stream, then a frame right after its release
  task automatic test_reset();
    begin_test("reset");
    for (int phase = 0; phase < PHASES_PER_CROSSING; phase++) begin
      cmd_source  source;
      cmd_source  wanted;
      cmd_segment seg;
      cmd_model   model;
      cmd_cfg_t   cfg;
      int         trigger_end;
      int         pattern;
      int         tag;

      // The trigger decision falls in the crossing of the cut
      cfg    = make_cfg(2, 4, 7);
      source = new();
      source.sync(3);
      source.trigger(3, 9);
      source.wrreg(chip_value(0, 7));
      trigger_end = source.bits.size() - 17;
      source.data(8'h10);
      source.data(8'h20);
      source.data(8'h30);
      seg              = make_segment(source, cfg);
      seg.cut_crossing = (trigger_end + 8) / NIBBLE_BITS + 1;
      seg.cut_phase    = phase;
      run_segment(seg, model);
      wanted = new();
      if (phase >= 1) wanted.trigger(3, 9);
      check_exact(wanted, cfg.chip_id, $sformatf("cut in phase %0d", phase));

      // First strobe in the first clock after reset, the old write must not resume
      pattern = $urandom_range(1, 15);
      tag     = $urandom_range(0, 31);
      cfg     = make_cfg(0, 4, 7);
      source  = new();
      source.sync();
      source.trigger(pattern, tag);
      source.data(8'h40);
      source.idle();
      seg              = make_segment(source, cfg);
      seg.start_phase  = (phase == 0) ? 7 : phase;
      seg.reset_cycles = 1 + phase;
      run_segment(seg, model);
      check(seen.size() > 13 && seen[9] == intent_output(source.intents[0]), $sformatf(
            "phase %0d: trigger after reset not in crossing 9", phase));
      check(seen.size() > 13 && seen[13].protocol, $sformatf(
            "phase %0d: stray DATA after reset not counted", phase));
      check_exact(source, cfg.chip_id, $sformatf("after reset %0d", phase));
    end

    // Reset while searching and in a partly received frame
    for (int cut = 0; cut < 6; cut++) begin
      cmd_source  source;
      cmd_segment seg;
      cmd_model   model;
      cmd_cfg_t   cfg;
      cfg    = make_cfg(4, 2, 1);
      source = new();
      source.sync(6);
      repeat (10) source.filler();
      seg              = make_segment(source, cfg);
      seg.cut_crossing = 5 + 7 * cut;
      seg.cut_phase    = $urandom_range(0, 7);
      run_segment(seg, model);
    end
  endtask

  // Every window that two valid frames show at a wrong alignment, searched by
  // a decoder that locks on one sync frame. The walk is cut after each sync
  // frame, which locks, and the next run starts with that frame less its first
  // bit, so only its wrong alignments are searched.
  task automatic test_false_lock();
    cmd_window_order        walk;
    bit                     wanted          [int];  // offset above the window bits
    bit                     presented       [int];
    bit                     tails           [int];
    bit                     heads           [int];
    int                     count;
    int                     expected_count;
    int                     missing;
    int                     extra;
    int                     runs;
    int                     position;
    int                     offset;
    logic            [63:0] pending;
    int                     pending_bits;
    logic            [ 3:0] next_nibble;
    logic            [15:0] window;
    int                     sent_bits;
    int                     close_bit;
    int                     crossing;
    bit                     expected_locked;
    string                  failure;
    string                  stream_failure;
    begin_test("false_lock");
    walk           = new();
    count          = walk.frames.size();
    expected_count = (TRIGGER_TYPES + 2 + 8) * DATA_VALUES + 3 * DATA_VALUES / 2 + 2;
    check(count == expected_count, $sformatf("%0d valid frames, not %0d", count, expected_count));
    check(walk.frames[0] == FRAME_SYNC, "sync frame differs from its symbols");

    // Windows at offsets 1 to 15 into any two valid frames
    for (int shift = 1; shift < FRAME_BITS; shift++) begin
      tails.delete();
      heads.delete();
      foreach (walk.frames[f]) begin
        tails[walk.frames[f]&((1<<(FRAME_BITS-shift))-1)] = 1'b1;
        heads[walk.frames[f]>>(FRAME_BITS-shift)] = 1'b1;
      end
      foreach (tails[tail]) begin
        foreach (heads[head]) wanted[(shift<<FRAME_BITS)|(tail<<shift)|head] = 1'b1;
      end
    end

    runs     = 0;
    position = 0;
    while (position < walk.order.size() - 1) begin
      cycles_at_test = cycles;
      runs++;
      failure        = "";
      stream_failure = "";

      @(negedge clk);
      rst_n           = 1'b0;
      bx_strobe       = 1'b0;
      chip_id         = '0;
      lock_syncs      = 4'd1;
      unlock_invalids = 4'd1;
      repeat (2) @(negedge clk);
      rst_n        = 1'b1;

      // Leading sync frame without its first bit
      pending      = 64'(FRAME_SYNC[14:0]);
      pending_bits = FRAME_BITS - 1;
      close_bit    = -1;
      sent_bits    = 0;
      window       = '0;
      crossing     = 0;

      forever begin
        // Frames up to the closing sync frame, then idle frames
        while (pending_bits < NIBBLE_BITS) begin
          if (close_bit >= 0) begin
            pending = {pending[47:0], FRAME_IDLE};
          end else begin
            position++;
            pending = {pending[47:0], walk.frames[walk.order[position]]};
            if (walk.order[position] == 0) close_bit = sent_bits + pending_bits + FRAME_BITS - 1;
          end
          pending_bits += FRAME_BITS;
        end
        next_nibble = pending[pending_bits-1-:NIBBLE_BITS];
        pending_bits -= NIBBLE_BITS;

        // Windows the decoder searches, and the sync frame only where it was sent
        for (int i = NIBBLE_BITS - 1; i >= 0; i--) begin
          window = {window[14:0], next_nibble[i]};
          offset = (sent_bits + 2) % FRAME_BITS;
          if (sent_bits >= FRAME_BITS - 1 && (close_bit < 0 || sent_bits <= close_bit)) begin
            if (offset != 0) presented[(offset<<FRAME_BITS)|window] = 1'b1;
            if (window == FRAME_SYNC && sent_bits != close_bit && stream_failure == "") begin
              stream_failure = $sformatf("sync frame in the stream at bit %0d", sent_bits);
            end
          end
          sent_bits++;
        end

        // Sample the outcome of the previous nibble, then strobe this one
        nibble = next_nibble;
        #10;
        expected_locked = close_bit >= 0 && close_bit < crossing * NIBBLE_BITS;
        if ((locked !== expected_locked || observed !== '0 || seu !== 1'b0) && failure == "") begin
          failure = $sformatf(
              "crossing %0d: locked_o %0b, expected %0b, outputs %s",
              crossing,
              locked,
              expected_locked,
              describe(
                  observed
              )
          );
        end
        if (expected_locked) break;
        #60;
        bx_strobe = 1'b1;
        #10;
        bx_strobe = 1'b0;
        crossing++;
      end
      check(stream_failure == "", $sformatf("run %0d: %s", runs, stream_failure));
      check(failure == "", $sformatf("run %0d: %s", runs, failure));
    end

    missing = 0;
    extra   = 0;
    foreach (wanted[key]) missing += !presented.exists(key);
    foreach (presented[key]) extra += !wanted.exists(key);
    check(missing == 0 && extra == 0, $sformatf(
          "%0d of %0d windows not searched, %0d unexpected", missing, wanted.size(), extra));
    check(runs == walk.runs, $sformatf("%0d runs, the walk has %0d", runs, walk.runs));
    $display("false lock: %0d valid frames, %0d frames in %0d runs, %0d windows", count,
             walk.order.size(), runs, presented.size());
  endtask

  // RANDOM STREAMS
  function automatic void random_stream(cmd_source source, cmd_cfg_t cfg, int frames, bit impaired);
    int ours;
    int chip;
    int addr;
    int value;
    int choice;
    int quiet;
    ours  = chip_value(0, cfg.chip_id);
    quiet = 0;
    source.junk(impaired ? $urandom_range(0, 40) : $urandom_range(0, 15));
    source.sync(effective(cfg.lock_syncs) + 1);
    while (source.frame_ends.size() < frames) begin
      choice = $urandom_range(0, 999);
      case ($urandom_range(
          0, 2
      ))
        0: chip = ours;
        1: chip = chip_value(1, $urandom_range(0, 7));
        default: chip = chip_value(0, $urandom_range(0, 7));
      endcase
      addr  = $urandom_range(0, 255);
      value = $urandom_range(0, 65535);
      quiet--;
      if (choice < 300) begin
        source.trigger($urandom_range(1, 15), $urandom_range(0, 31));
      end else if (choice < 360) begin
        source.idle();
      end else if (choice < 400) begin
        source.sync();
      end else if (choice < 440) begin
        source.ecr($urandom_range(0, 31));
      end else if (choice < 480) begin
        source.bcr($urandom_range(0, 31));
      end else if (choice < 540) begin
        source.cal(chip);
      end else if (choice < 680) begin
        source.wrreg(chip);
        if ($urandom_range(0, 3) == 0) source.filler();
        source.data(addr);
        if ($urandom_range(0, 3) == 0) source.filler();
        source.data(value >> 8);
        if ($urandom_range(0, 3) == 0) source.filler();
        source.data(value & 8'hFF);
        source.intend(INTENT_WRITE, .chip(chip), .addr(addr), .data(value));
      end else if (choice < 760) begin
        source.rdreg(chip);
        if ($urandom_range(0, 3) == 0) source.filler();
        source.data(addr);
        source.intend(INTENT_READ, .chip(chip), .addr(addr));
      end else if (choice < 780) begin
        source.data(addr);
      end else if (choice < 800) begin
        // An abandoned header is always followed by a complete write
        if ($urandom_range(0, 1)) begin
          source.wrreg(chip);
          repeat ($urandom_range(0, 2)) source.data(addr);
        end else begin
          source.rdreg(chip);
        end
        source.write_reg(chip, addr, value);
      end else if (choice < 830 && impaired) begin
        case ($urandom_range(
            0, 3
        ))
          0: source.frame(TYPE_SYMBOL[$urandom_range(30, 34)], DATA_SYMBOL[$urandom_range(0, 31)]);
          1: source.frame(TYPE_SYMBOL[$urandom_range(0, 14)], DATA_SYMBOL[$urandom_range(32, 34)]);
          2: source.frame(SYM_CAL, DATA_SYMBOL[chip|1]);
          default: source.frame(SYM_SYNC, SYM_IDLE_DATA);
        endcase
      end else if (choice < 870 && impaired && quiet <= 0) begin
        // One impairment, then syncs for the relock before the next one
        case ($urandom_range(
            0, 2
        ))
          0: source.slip_drop(source.bits.size() - $urandom_range(1, 16));
          1: source.slip_repeat(source.bits.size() - $urandom_range(1, 16));
          default: source.flip(source.bits.size() - $urandom_range(1, 16));
        endcase
        repeat ($urandom_range(0, 3)) source.filler();
        source.sync(effective(cfg.lock_syncs) + effective(cfg.unlock_invalids) + 2);
        quiet = 4;
      end else begin
        source.filler();
      end
    end
  endfunction

  task automatic test_random();
    int unsigned seeds  [4] = '{32'd7, 32'd1009, 32'd65537, 32'd424242};
    int          locks  [4] = '{4, 0, 1, 3};
    int          unlocks[4] = '{15, 0, 6, 2};
    foreach (seeds[s]) begin
      cmd_source  source;
      cmd_segment seg;
      cmd_model   model;
      cmd_cfg_t   cfg;
      string      what;
      process::self().srandom(seeds[s]);
      begin_test($sformatf("random seed %0d", seeds[s]));
      cfg    = make_cfg(locks[s], unlocks[s], $urandom_range(0, 7));
      source = new();
      random_stream(source, cfg, 4000, s != 0);
      seg = make_segment(source, cfg);
      run_segment(seg, model);
      what = $sformatf("seed %0d", seeds[s]);
      if (s == 0) check_exact(source, cfg.chip_id, what);
      else check_safe(source, cfg.chip_id, what);
      check(model.executed > 2000, $sformatf("%s: only %0d frames executed", what, model.executed));
      if (s != 0)
        check(model.unlock_count >= 5, $sformatf("%s: only %0d relocks", what, model.unlock_count));
      $display(
          "%s: lock %0d unlock %0d chip %0d, %0d frames, %0d executed, %0d dropped, %0d locks, %0d commands",
          what, cfg.lock_syncs, cfg.unlock_invalids, cfg.chip_id, source.frame_ends.size(),
          model.executed, model.dropped, model.lock_count, count_seen(3));
    end
  endtask

  initial begin
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (SUITE == "random") begin
      test_random();
    end else begin
      test_false_lock();
      test_lock_offsets();
      test_lock_in_a_row();
      test_frame_types();
      test_invalid_frames();
      test_protocol();
      test_interleave();
      test_relock_same_nibble();
      test_slips();
      test_flips();
      test_prefix_slips();
      test_upsets();
      test_reset();
    end
    $display("%0d checks, %0d errors, %0d upsets", checks, errors, upsets);
    if (errors == 0 && checks > 1000) $display("TEST PASSED");
    else $display("FAIL %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
