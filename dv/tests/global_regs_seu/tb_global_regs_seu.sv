// Upsets in every copy of every triplicated register of the register file.
`timescale 1ns / 1ps

module tb_global_regs_seu;

  import omr_pkg::*;
  import omr_regs_model_pkg::*;

  localparam int unsigned CORE_COLS = 56;
  localparam int unsigned MAX_LATENCY = 500;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned WRITE_EFFECT = 4 * PHASES;

  // triplicated registers of the file, in hook order
  localparam int unsigned RW_HOOKS = 17;
  localparam int unsigned COUNTER_HOOK = RW_HOOKS;  // SEU_REGS, then the other counters
  localparam int unsigned COLS_HOOK = COUNTER_HOOK + COUNTERS;
  localparam int unsigned READ_DATA_HOOK = COLS_HOOK + 1;
  localparam int unsigned LOSS_HOOK = COLS_HOOK + 2;
  localparam int unsigned QUEUE_HOOK = COLS_HOOK + 3;
  localparam int unsigned HOOKS = COLS_HOOK + 4;

  // register address of each plain read-write hook
  localparam int RW_HOOK_ADDR[RW_HOOKS] = '{
      'h00,
      'h01,
      'h02,
      'h03,
      'h04,
      'h05,
      'h06,
      'h07,
      'h08,
      'h09,
      'h0A,
      'h0B,
      'h14,
      'h15,
      'h16,
      'h17,
      'h1A
  };

  `include "global_regs_bench.svh"

  // UPSET HOOKS
  // Each hook watches one omr_tmr_reg and flips bits of one of its copies when
  // the injection event names it. Mode 3 overwrites all three copies alike.
  logic [HOOKS-1:0][63:0] copy_a;
  logic [HOOKS-1:0][63:0] copy_b;
  logic [HOOKS-1:0][63:0] copy_c;
  logic [HOOKS-1:0][63:0] voted;
  logic [HOOKS-1:0]       write_enable;
  int                     width        [HOOKS];
  bit                     inject_target[HOOKS];
  int                     inject_copy  [HOOKS];
  logic [     63:0]       inject_value [HOOKS];
  event                   inject_event;

  `define TMR_HOOK(ID, PATH) \
  assign copy_a[ID] = 64'(PATH.u_copy_a.value_q); \
  assign copy_b[ID] = 64'(PATH.u_copy_b.value_q); \
  assign copy_c[ID] = 64'(PATH.u_copy_c.value_q); \
  assign voted[ID] = 64'(PATH.q_o); \
  assign write_enable[ID] = PATH.en_i; \
  initial width[ID] = $bits(PATH.q_o); \
  always @(inject_event) begin \
    if (inject_target[ID]) begin \
      case (inject_copy[ID]) \
        0: PATH.u_copy_a.value_q = PATH.u_copy_a.value_q ^ inject_value[ID]; \
        1: PATH.u_copy_b.value_q = PATH.u_copy_b.value_q ^ inject_value[ID]; \
        2: PATH.u_copy_c.value_q = PATH.u_copy_c.value_q ^ inject_value[ID]; \
        default: begin \
          PATH.u_copy_a.value_q = inject_value[ID]; \
          PATH.u_copy_b.value_q = inject_value[ID]; \
          PATH.u_copy_c.value_q = inject_value[ID]; \
        end \
      endcase \
    end \
  end

  `TMR_HOOK(0, dut.g_rw[0].u_reg)
  `TMR_HOOK(1, dut.g_rw[1].u_reg)
  `TMR_HOOK(2, dut.g_rw[2].u_reg)
  `TMR_HOOK(3, dut.g_rw[3].u_reg)
  `TMR_HOOK(4, dut.g_rw[4].u_reg)
  `TMR_HOOK(5, dut.g_rw[5].u_reg)
  `TMR_HOOK(6, dut.g_rw[6].u_reg)
  `TMR_HOOK(7, dut.g_rw[7].u_reg)
  `TMR_HOOK(8, dut.g_rw[8].u_reg)
  `TMR_HOOK(9, dut.g_rw[9].u_reg)
  `TMR_HOOK(10, dut.g_rw[10].u_reg)
  `TMR_HOOK(11, dut.g_rw[11].u_reg)
  `TMR_HOOK(12, dut.g_rw[12].u_reg)
  `TMR_HOOK(13, dut.g_rw[13].u_reg)
  `TMR_HOOK(14, dut.g_rw[14].u_reg)
  `TMR_HOOK(15, dut.g_rw[15].u_reg)
  `TMR_HOOK(16, dut.g_rw[16].u_reg)
  `TMR_HOOK(17, dut.g_counter[0].u_count)
  `TMR_HOOK(18, dut.g_counter[1].u_count)
  `TMR_HOOK(19, dut.g_counter[2].u_count)
  `TMR_HOOK(20, dut.g_counter[3].u_count)
  `TMR_HOOK(21, dut.g_counter[4].u_count)
  `TMR_HOOK(22, dut.g_counter[5].u_count)
  `TMR_HOOK(23, dut.g_counter[6].u_count)
  `TMR_HOOK(24, dut.g_counter[7].u_count)
  `TMR_HOOK(25, dut.g_counter[8].u_count)
  `TMR_HOOK(26, dut.g_counter[9].u_count)
  `TMR_HOOK(27, dut.u_pix_cols)
  `TMR_HOOK(28, dut.u_pix_read_data)
  `TMR_HOOK(29, dut.u_loss)
  `TMR_HOOK(30, dut.u_queue_state)

  `undef TMR_HOOK

  function automatic logic [63:0] random_flip(input int bits);
    logic [63:0] flip;
    do begin
      flip = {32'($urandom), 32'($urandom)};
      if ($urandom_range(0, 1) == 0) flip = 64'(1) << $urandom_range(0, bits - 1);
      if (bits < 64) flip &= (64'(1) << bits) - 1;
    end while (flip == '0);
    return flip;
  endfunction

  function automatic bit copies_agree(input int id, input logic [63:0] value);
    return copy_a[id] == value && copy_b[id] == value && copy_c[id] == value;
  endfunction

  int expected_pulses = 0;

  // Upsets in the listed hooks on one clock, each in the given or a random copy.
  task automatic inject(input int ids[$], input bit check_scrub, input int copy = -1);
    logic [63:0] prior[HOOKS];
    omr_cfg_t    cfg_before;
    foreach (inject_target[id]) inject_target[id] = 1'b0;
    foreach (ids[index]) begin
      inject_target[ids[index]] = 1'b1;
      inject_copy[ids[index]]   = (copy < 0) ? $urandom_range(0, 2) : copy;
      inject_value[ids[index]]  = random_flip(width[ids[index]]);
      prior[ids[index]]         = voted[ids[index]];
    end
    cfg_before = cfg;
    ->inject_event;
    #0.2;
    foreach (ids[index]) begin
      int id;
      id = ids[index];
      check(voted[id] == prior[id], $sformatf("hook %0d voted output held through an upset", id));
      check(!copies_agree(id, prior[id]), $sformatf("hook %0d upset landed", id));
    end
    check(cfg == cfg_before, "cfg_o held through an upset");
    @(posedge clk);
    #0.2;
    if (check_scrub) begin
      foreach (ids[index]) begin
        check(copies_agree(ids[index], prior[ids[index]]), $sformatf(
              "hook %0d scrubbed on the next clock", ids[index]));
      end
    end
    model.count(C_SEU_REGS, ids.size());
    expected_pulses++;
    tick(1);
  endtask

  task automatic set_all_copies(input int id, input logic [63:0] value);
    foreach (inject_target[index]) inject_target[index] = (index == id);
    inject_copy[id]  = 3;
    inject_value[id] = value;
    ->inject_event;
    #0.2;
    tick(1);
  endtask

  // EVERY COPY OF EVERY REGISTER
  task automatic test_single_upsets();
    for (int round = 0; round < 3; round++) begin
      // fresh register contents, so upsets act on varied values
      for (int hook = 0; hook < RW_HOOKS; hook++) begin
        reg_write(RW_HOOK_ADDR[hook], $urandom_range(0, 'hFFFF));
      end
      for (int index = 0; index < 4; index++) reg_write('h10 + index, $urandom_range(0, 'hFFFF));
      tick(WRITE_EFFECT);

      for (int id = 0; id < HOOKS; id++) begin
        for (int copy = 0; copy < 3; copy++) begin
          int ids[$];
          ids = '{id};
          inject(ids, 1'b1, copy);
          tick(6);
          if (id < RW_HOOKS) reg_read(RW_HOOK_ADDR[id]);
          if (id >= COUNTER_HOOK && id < COLS_HOOK) reg_read(COUNTER_FIRST + id - COUNTER_HOOK);
          if (id == COLS_HOOK) reg_read('h10 + $urandom_range(0, 3));
          if (id == READ_DATA_HOOK) reg_read('h19);
          if (id == LOSS_HOOK) reg_read('h21);
          reg_read('h23);
          drain_readbacks();
        end
      end
      check(seu_pulses == expected_pulses, $sformatf(
            "seu_o pulsed %0d times for %0d upset clocks", seu_pulses, expected_pulses));
    end
  endtask

  // SEVERAL REGISTERS IN ONE CLOCK
  task automatic test_multiple_upsets();
    for (int trial = 0; trial < 50; trial++) begin
      int ids[$];
      int count;
      count = $urandom_range(2, 6);
      while (ids.size() < count) begin
        int id;
        id = $urandom_range(0, HOOKS - 1);
        if (!(id inside {ids})) ids.push_back(id);
      end
      inject(ids, 1'b1);
      tick(6);
      reg_read('h23);
      drain_readbacks();
    end
    check(seu_pulses == expected_pulses, "one seu_o pulse per clock with corrections");
  endtask

  // WRITE AND SCRUB ON ONE CLOCK
  task automatic test_write_meets_scrub();
    for (int trial = 0; trial < 120; trial++) begin
      int hook;
      int addr;
      int data;
      int unsigned waited;
      int ids[$];
      hook          = (trial % 6 == 5) ? COLS_HOOK : $urandom_range(0, RW_HOOKS - 1);
      addr          = (hook == COLS_HOOK) ? 'h10 + $urandom_range(0, 3) : RW_HOOK_ADDR[hook];
      data          = $urandom_range(0, 'hFFFF);
      reg_req       = '0;
      reg_req.write = 1'b1;
      reg_req.addr  = REG_ADDR_W'(addr);
      reg_req.data  = REG_DATA_W'(data);
      void'(model.write(addr, data));
      tick(1);
      reg_req = '0;
      waited  = 0;
      while (!write_enable[hook] && waited < 8) begin
        #0.2;
        if (!write_enable[hook]) tick(1);
        waited++;
      end
      check(write_enable[hook] == 1'b1, "write reaches the register");
      ids = '{hook};
      inject(ids, 1'b0);
      // inject() has moved one clock past the write edge
      if (hook == COLS_HOOK) begin
        logic [63:0] columns;
        columns = {
          16'(model.stored['h13]),
          16'(model.stored['h12]),
          16'(model.stored['h11]),
          16'(model.stored['h10])
        };
        columns &= (64'(1) << CORE_COLS) - 1;
        check(copies_agree(hook, columns), "written column mask in all copies");
      end else begin
        check(copies_agree(hook, 64'(model.stored[addr])), $sformatf(
              "written value of 0x%02h in all copies", addr));
      end
      tick(WRITE_EFFECT);
      check(cfg == model.cfg(), "cfg_o after a write that met a scrub");
      reg_read(addr);
      reg_read('h23);
      drain_readbacks();
    end
  endtask

  // COUNTERS COUNTING THROUGH UPSETS
  task automatic test_counting_through_upsets();
    for (int step = 0; step < 4000; step++) begin
      monitor.cmd_invalid  = ($urandom_range(0, 3) == 0);
      monitor.cmd_protocol = ($urandom_range(0, 3) == 0);
      monitor.trig_lost    = ($urandom_range(0, 3) == 0);
      monitor.empty_event  = ($urandom_range(0, 3) == 0);
      monitor.truncated    = ($urandom_range(0, 3) == 0);
      monitor.duplicate    = ($urandom_range(0, 3) == 0);
      monitor.watchdog     = ($urandom_range(0, 3) == 0);
      monitor.seu          = SEU_SOURCES'($urandom);
      monitor.lost_hits    = LOSS_SUM_W'($urandom);
      count_monitor();
      if ($urandom_range(0, 9) == 0) begin
        int ids[$];
        ids = '{(step % 2 == 0) ? LOSS_HOOK : COUNTER_HOOK + $urandom_range(0, COUNTERS - 1)};
        inject(ids, 1'b0);
      end else begin
        tick(1);
      end
    end
    monitor = '0;
    tick(8);
    for (int addr = 'h21; addr <= 'h2C; addr++) reg_read(addr);
    drain_readbacks();
  endtask

  // READBACK QUEUE THROUGH UPSETS
  task automatic test_queue_upsets();
    timing_checked = 1'b0;
    readback_ready = 1'b0;
    for (int index = 0; index < 10; index++) reg_read($urandom_range(0, 'h0B), 4);
    tick(8);
    for (int trial = 0; trial < 30; trial++) begin
      int ids[$];
      ids = '{QUEUE_HOOK};
      inject(ids, 1'b1);
      tick(2);
    end
    check(readback_valid, "queue still holds its readbacks");
    while (pending_q.size() != 0) begin
      readback_ready = ($urandom_range(0, 1) == 0);
      if ($urandom_range(0, 3) == 0) begin
        int ids[$];
        ids = '{QUEUE_HOOK};
        inject(ids, 1'b0);
      end else begin
        tick(1);
      end
    end
    readback_ready = 1'b1;
    timing_checked = 1'b1;
    tick(4);
    check(!readback_valid, "queue empty after the drain");
    reg_read('h23);
    drain_readbacks();
  endtask

  // SEU_REGS SATURATES
  task automatic test_seu_saturation();
    set_all_copies(COUNTER_HOOK, 64'hFFFD);
    model.counter[C_SEU_REGS] = 'hFFFD;
    tick(4);
    reg_read('h23);
    for (int trial = 0; trial < 6; trial++) begin
      int ids[$];
      ids = '{$urandom_range(0, RW_HOOKS - 1)};
      inject(ids, 1'b1);
      tick(4);
      reg_read('h23);
    end
    drain_readbacks();
    check(model.counter[C_SEU_REGS] == 'hFFFF, "model SEU_REGS saturated");
  endtask

  // SEQUENCE
  initial begin
    foreach (inject_target[id]) inject_target[id] = 1'b0;
    start_bench();

    test_single_upsets();
    test_multiple_upsets();
    test_write_meets_scrub();
    test_counting_through_upsets();
    test_queue_upsets();
    test_seu_saturation();

    check(seu_pulses == expected_pulses, $sformatf(
          "seu_o pulsed %0d times for %0d upset clocks", seu_pulses, expected_pulses));
    finish_test($sformatf(
                "global_regs_seu: %0d checks, %0d upset clocks, %0d readbacks, %0d errors",
                checks,
                expected_pulses,
                readbacks,
                errors
                ), checks > 1000 && expected_pulses > 300);
  end

endmodule
