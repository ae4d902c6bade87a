// Register file against the map model: access, clamps, pixel commands, counters and readback queue.
`timescale 1ns / 1ps

module tb_global_regs
  import omr_pkg::*;
  import omr_regs_model_pkg::*;
#(
    parameter int unsigned CORE_COLS   = 56,
    parameter int unsigned MAX_LATENCY = 500
);

  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;
  localparam int unsigned WRITE_EFFECT = 4 * PHASES;  // four crossings
  localparam int unsigned PIX_RESPONSE_MAX = 64;

  `include "global_regs_bench.svh"

  // PIXEL COMMAND MONITOR AND MATRIX MODEL
  typedef struct {
    pixcfg_req_t request;
    int unsigned at;
  } pix_op_t;

  pix_op_t                   pix_ops                 [$];
  int                        pix_response_delay = 40;
  logic    [PIXEL_CFG_W-1:0] pix_response_data;

  always @(posedge clk) begin
    if (rst_n && pixcfg_req.op != PIXCFG_NONE) begin
      pix_ops.push_back('{pixcfg_req, cycle});
      if (pixcfg_req.op == PIXCFG_READ) begin
        fork
          begin
            logic [PIXEL_CFG_W-1:0] data;
            data = PIXEL_CFG_W'($urandom);
            pix_response_data = data;
            repeat (pix_response_delay) @(negedge clk);
            pixcfg_rsp.valid = 1'b1;
            pixcfg_rsp.data = pixel_cfg_t'(data);
            model.pix_read_data = 'h8000 | int'(data);
            @(negedge clk);
            pixcfg_rsp.valid = 1'b0;
            pixcfg_rsp.data  = pixel_cfg_t'(PIXEL_CFG_W'($urandom));
          end
        join_none
      end
    end
  end

  task automatic check_cfg(input string when);
    omr_cfg_t expected;
    expected = model.cfg();
    check(cfg == expected, $sformatf("cfg_o %s: got %h, expected %h", when, cfg, expected));
  endtask

  function automatic int random_data();
    case ($urandom_range(
        0, 3
    ))
      0: return 0;
      1: return 'hFFFF;
      default: return int'($urandom_range(0, 'hFFFF));
    endcase
  endfunction

  // RESET VALUES
  task automatic test_reset_values();
    check_cfg("after reset");
    check(status == '0, "status_o zero after reset");
    check(pixcfg_req.op == PIXCFG_NONE, "no pixel request after reset");
    for (int addr = 0; addr < 256; addr++) begin
      reg_read(addr);
    end
    drain_readbacks();
    reg_read('h2C);
    drain_readbacks();
  endtask

  // WRITE AND READ BACK
  task automatic test_write_read();
    int addrs[$];
    foreach (model.map[index]) begin
      if (model.map[index].access == ACCESS_RW) addrs.push_back(model.map[index].addr);
    end
    for (int round = 0; round < 12; round++) begin
      addrs.shuffle();
      foreach (addrs[index]) begin
        int data;
        data = random_data();
        reg_write(addrs[index], data, $urandom_range(1, 8));
        tick(WRITE_EFFECT);
        check_cfg($sformatf("after writing 0x%04h to 0x%02h", data, addrs[index]));
        reg_read(addrs[index], $urandom_range(1, 8));
      end
      drain_readbacks();
    end
  endtask

  // LATENCY CLAMP AND LANE MODE
  task automatic test_clamps();
    int values[$];
    values = '{
        0,
        1,
        15,
        16,
        17,
        100,
        MAX_LATENCY - 1,
        MAX_LATENCY,
        MAX_LATENCY + 1,
        499,
        500,
        501,
        511,
        512,
        'h1F4,
        'h0210,
        'h7FFF,
        'h8000,
        'hFFFF
    };
    foreach (values[index]) begin
      reg_write('h00, values[index]);
      tick(WRITE_EFFECT);
      check_cfg($sformatf("latency write %0d", values[index]));
      check(
          int'(cfg.latency) == ((values[index] < 16) ? 16 :
                                  (values[index] > MAX_LATENCY) ? MAX_LATENCY : values[index]),
          $sformatf("latency %0d written, %0d seen", values[index], cfg.latency));
      reg_read('h00);
    end
    for (int mode = 0; mode < 8; mode++) begin
      int data;
      data = ($urandom_range(0, 'h3FFF) << 2) | (mode & 3);
      reg_write('h04, data);
      tick(WRITE_EFFECT);
      check(cfg.lane_mode == lane_mode_e'(((mode & 3) == 3) ? 2 : (mode & 3)), $sformatf(
            "lane mode after writing 0x%04h", data));
      reg_read('h04);
    end
    drain_readbacks();
  endtask

  // READ-ONLY AND UNDEFINED ADDRESSES
  task automatic test_ignored_writes();
    for (int addr = 0; addr < 256; addr++) begin
      if (!model.writable(addr)) reg_write(addr, random_data(), $urandom_range(1, 4));
    end
    tick(WRITE_EFFECT);
    check_cfg("after writes to read-only and undefined addresses");
    for (int addr = 0; addr < 'h40; addr++) begin
      reg_read(addr);
    end
    for (int trial = 0; trial < 40; trial++) begin
      reg_read($urandom_range('h40, 'hFF));
    end
    drain_readbacks();
  endtask

  // PIXEL COMMANDS
  task automatic test_pixel_commands();
    for (int trial = 0; trial < 60; trial++) begin
      int command;
      int expected_ops;
      reg_write('h10, random_data());
      reg_write('h11, random_data());
      reg_write('h12, random_data());
      reg_write('h13, random_data());
      reg_write('h14, random_data());
      reg_write('h15, random_data());
      reg_write('h16, random_data());
      reg_write('h17, random_data());
      reg_write('h1A, random_data());
      tick(4);
      pix_ops = {};
      command = (trial < 8) ? trial : int'($urandom_range(0, 'hFFFF));
      pix_response_delay = $urandom_range(24, PIX_RESPONSE_MAX - 8);
      reg_write('h18, command, 10);
      expected_ops = (command & 1) + ((command >> 1) & 1);
      check(pix_ops.size() == expected_ops, $sformatf(
            "PIX_CMD 0x%04h gave %0d requests, expected %0d", command, pix_ops.size(), expected_ops
            ));
      if (pix_ops.size() == expected_ops && (command & 1)) begin
        pixcfg_req_t request;
        request = pix_ops[0].request;
        check(request.op == PIXCFG_WRITE, "pixel write first");
        check(request.column_mask == model.column_mask(), $sformatf(
              "column mask %h, expected %h", request.column_mask, model.column_mask()));
        check(int'(request.pixel_mask) == model.stored['h15], "pixel mask");
        check(int'(request.row) == model.stored['h14], "pixel row of the write");
        check(int'(request.field_mask) == model.stored['h1A], "field mask");
        check(int'(request.data) == model.stored['h16], "pixel data");
      end
      if (pix_ops.size() == expected_ops && (command & 2)) begin
        pixcfg_req_t request;
        request = pix_ops[expected_ops-1].request;
        check(request.op == PIXCFG_READ, "pixel read request");
        check(int'(request.row) == model.stored['h14], "pixel row of the read");
        check(int'(request.read_column) == model.stored['h17], "pixel read column");
        if (expected_ops == 2) begin
          check(pix_ops[1].at == pix_ops[0].at + 1, "read follows the write on the next clock");
        end
        reg_read('h19);
        tick(PIX_RESPONSE_MAX);
        reg_read('h19);
      end
      tick(PIX_RESPONSE_MAX);
      reg_read('h18);
      drain_readbacks();
    end
  endtask

  // COUNTERS, LOSS AND STATUS
  task automatic quiet_monitor();
    monitor.cmd_invalid  = 1'b0;
    monitor.cmd_protocol = 1'b0;
    monitor.trig_lost    = 1'b0;
    monitor.empty_event  = 1'b0;
    monitor.truncated    = 1'b0;
    monitor.duplicate    = 1'b0;
    monitor.watchdog     = 1'b0;
    monitor.seu          = '0;
    monitor.lost_hits    = '0;
  endtask

  task automatic drive_monitor(input int unsigned percent, input bit large_loss);
    monitor.cmd_invalid = ($urandom_range(0, 99) < percent);
    monitor.cmd_protocol = ($urandom_range(0, 99) < percent);
    monitor.trig_lost = ($urandom_range(0, 99) < percent);
    monitor.empty_event = ($urandom_range(0, 99) < percent);
    monitor.truncated = ($urandom_range(0, 99) < percent);
    monitor.duplicate = ($urandom_range(0, 99) < percent);
    monitor.watchdog = ($urandom_range(0, 99) < percent);
    monitor.seu = ($urandom_range(0, 99) < percent) ? SEU_SOURCES'($urandom) : '0;
    monitor.lost_hits = large_loss ? LOSS_SUM_W'($urandom_range(200000, 262143)) :
        LOSS_SUM_W'($urandom_range(0, 40));
    monitor.cmd_locked = ($urandom_range(0, 63) == 0) ? !monitor.cmd_locked : monitor.cmd_locked;
    monitor.l1id = L1ID_W'($urandom);
    monitor.bcid = BCID_W'($urandom);
    foreach (adc_result[channel]) adc_result[channel] = ADC_W'($urandom);

    count_monitor();
  endtask

  task automatic settle_monitor();
    quiet_monitor();
    model.locked = monitor.cmd_locked;
    model.l1id   = monitor.l1id;
    model.bcid   = monitor.bcid;
    foreach (adc_result[channel]) model.adc[channel] = adc_result[channel];
    tick(8);
  endtask

  task automatic read_monitoring();
    status_t expected;
    expected.cmd_locked = model.locked;
    expected.l1id       = L1ID_W'(model.l1id);
    expected.bcid       = BCID_W'(model.bcid);
    expected.lost_hits  = 16'(model.loss);
    check(status == expected, $sformatf("status_o %h, expected %h", status, expected));
    for (int addr = 'h20; addr <= 'h2E; addr++) reg_read(addr);
    for (int addr = 'h30; addr <= 'h37; addr++) reg_read(addr);
    drain_readbacks();
  endtask

  task automatic test_counters();
    for (int burst = 0; burst < 6; burst++) begin
      int unsigned length;
      length = $urandom_range(200, 2000);
      repeat (length) begin
        drive_monitor((burst == 5) ? 90 : $urandom_range(2, 40), 1'b0);
        tick(1);
      end
      settle_monitor();
      read_monitoring();
    end

    // wrap the 32-bit loss counter
    begin
      longint unsigned total;
      total = model.loss;
      repeat (20000) begin
        drive_monitor(0, 1'b1);
        total += monitor.lost_hits;
        tick(1);
      end
      settle_monitor();
      check(total > 64'hFFFF_FFFF, "lost hits passed 2^32");
      read_monitoring();
    end
  endtask

  // READBACK QUEUE FULL
  task automatic test_queue_full();
    int addrs [$];
    int reads;
    timing_checked = 1'b0;
    hold_ready = 1'b1;
    readback_ready = 1'b0;
    reads = READBACK_DEPTH + 4 + $urandom_range(0, 4);
    for (int index = 0; index < reads; index++) begin
      int addr;
      addr = (index % 3 == 0) ? 'h26 : int'($urandom_range(0, 'h0B));
      reg_read(addr, $urandom_range(4, 6));
    end
    tick(20);
    check(readback_valid, "readback waiting while ready is low");
    hold_ready = 1'b0;
    while (pending_q.size() != 0) begin
      readback_ready = ($urandom_range(0, 2) == 0);
      tick(1);
    end
    readback_ready = 1'b1;
    tick(4);
    check(!readback_valid, "queue empty after the drain");
    check(readbacks > 0, "readbacks seen");
    reg_read('h26);
    drain_readbacks();
    timing_checked = 1'b1;
  endtask

  // BACK-TO-BACK READS UNDER BACK-PRESSURE
  task automatic test_back_to_back();
    timing_checked = 1'b0;
    for (int index = 0; index < 3000; index++) begin
      int addr;
      readback_ready = ($urandom_range(0, 3) != 0);
      while (pending_q.size() > READBACK_DEPTH / 2) begin
        tick(1);
        readback_ready = ($urandom_range(0, 3) != 0);
      end
      do addr = $urandom_range(0, 'h3F); while (addr == 'h2C);
      reg_read(addr, $urandom_range(1, 3));
    end
    readback_ready = 1'b1;
    drain_readbacks();
    timing_checked = 1'b1;
    reg_read('h2C);
    drain_readbacks();
  endtask

  // SATURATION
  task automatic test_saturation();
    monitor.cmd_invalid  = 1'b1;
    monitor.cmd_protocol = 1'b1;
    monitor.trig_lost    = 1'b1;
    monitor.empty_event  = 1'b1;
    monitor.truncated    = 1'b1;
    monitor.duplicate    = 1'b1;
    monitor.watchdog     = 1'b1;
    monitor.seu          = '1;
    for (int index = 0; index < 66000; index++) begin
      model.count(C_CMD_INVALID, 1);
      model.count(C_CMD_PROTOCOL, 1);
      model.count(C_TRIG_LOST, 1);
      model.count(C_EMPTY_EVENTS, 1);
      model.count(C_TRUNCATED, 1);
      model.count(C_DUPLICATES, 1);
      model.count(C_WATCHDOG_EVENTS, 1);
      model.count(C_SEU_LOGIC, SEU_SOURCES);
      reg_write($urandom_range('h40, 'hFF), 0, 1);
    end
    settle_monitor();
    foreach (model.counter[index]) begin
      if (index != C_SEU_REGS) begin
        check(model.counter[index] == 'hFFFF, $sformatf("model %s saturated", COUNTER_NAME[index]));
      end
    end
    read_monitoring();

    // a saturated counter stays put under more events
    repeat (100) begin
      drive_monitor(50, 1'b0);
      tick(1);
    end
    settle_monitor();
    read_monitoring();
  endtask

  // SEQUENCE
  initial begin
    start_bench();

    test_reset_values();
    test_write_read();
    test_clamps();
    test_ignored_writes();
    test_pixel_commands();
    test_counters();
    test_queue_full();
    test_back_to_back();
    test_saturation();

    check(seu_pulses == 0, "no correction without an upset");
    finish_test($sformatf(
                "global_regs (CORE_COLS %0d, MAX_LATENCY %0d): %0d checks, %0d readbacks, %0d errors",
                CORE_COLS,
                MAX_LATENCY,
                checks,
                readbacks,
                errors
                ), checks > 1000 && readbacks > 1000);
  end

endmodule
