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
  localparam int unsigned READ_LATENCY_MAX = 8;  // clocks from read pulse to readback
  localparam int unsigned WRITE_EFFECT = 4 * PHASES;  // four crossings
  localparam int unsigned PIX_RESPONSE_MAX = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int checks = 0;
  int errors = 0;

  always #1.5625 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DEVICE UNDER TEST
  reg_req_t                                   reg_req;
  omr_cfg_t                                   cfg;
  omr_monitor_t                               monitor;
  logic         [ADC_CHANNELS-1:0][ADC_W-1:0] adc_result;
  pixcfg_rsp_t                                pixcfg_rsp;
  pixcfg_req_t                                pixcfg_req;
  logic                                       readback_valid;
  readback_t                                  readback;
  logic                                       readback_ready;
  status_t                                    status;
  logic                                       seu;

  omr_global_regs #(
      .CORE_COLS  (CORE_COLS),
      .MAX_LATENCY(MAX_LATENCY)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .reg_req_i       (reg_req),
      .cfg_o           (cfg),
      .monitor_i       (monitor),
      .adc_result_i    (adc_result),
      .pixcfg_rsp_i    (pixcfg_rsp),
      .pixcfg_req_o    (pixcfg_req),
      .readback_valid_o(readback_valid),
      .readback_o      (readback),
      .readback_ready_i(readback_ready),
      .status_o        (status),
      .seu_o           (seu)
  );

  regs_model model;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("ERROR at cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic tick(input int unsigned clocks);
    repeat (clocks) @(negedge clk);
  endtask

  // READBACK SCOREBOARD
  typedef struct {
    readback_t   expected;
    int unsigned issued;
  } pending_t;

  pending_t pending_q                                                                    [$];
  bit       timing_checked = 1'b1;  // readback latency is checked while ready stays high
  int       readbacks = 0;
  int       seu_pulses = 0;

  always @(posedge clk) begin
    if (rst_n && seu) seu_pulses++;
    if (rst_n && readback_valid && readback_ready) begin
      readbacks++;
      if (pending_q.size() == 0) begin
        check(1'b0, $sformatf("readback of 0x%02h with none expected", readback.addr));
      end else begin
        pending_t head;
        head = pending_q.pop_front();
        check(readback.addr == head.expected.addr, $sformatf(
              "readback address 0x%02h, expected 0x%02h", readback.addr, head.expected.addr));
        check(readback.data == head.expected.data, $sformatf(
              "readback of 0x%02h is 0x%04h, expected 0x%04h",
              readback.addr,
              readback.data,
              head.expected.data
              ));
        if (timing_checked) begin
          check(cycle - head.issued <= READ_LATENCY_MAX, $sformatf(
                "readback of 0x%02h took %0d clocks", readback.addr, cycle - head.issued));
        end
      end
    end
  end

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

  // REGISTER ACCESS
  bit hold_ready = 1'b0;  // readback_ready held low by the queue test

  task automatic reg_write(input int addr, input int data, input int unsigned gap = 8);
    void'(model.write(addr, data));
    if (addr == 'h18 && (data & 2)) model.pix_read_data = 0;
    reg_req       = '0;
    reg_req.write = 1'b1;
    reg_req.addr  = REG_ADDR_W'(addr);
    reg_req.data  = REG_DATA_W'(data);
    tick(1);
    reg_req = '0;
    tick(gap - 1);
  endtask

  task automatic reg_read(input int addr, input int unsigned gap = 8);
    int value;
    value = model.read(addr);
    if (hold_ready && pending_q.size() >= READBACK_DEPTH) begin
      model.count(C_CMD_PROTOCOL, 1);
    end else begin
      pending_t entry;
      entry.expected.addr = REG_ADDR_W'(addr);
      entry.expected.data = REG_DATA_W'(value);
      entry.issued        = cycle;
      pending_q.push_back(entry);
    end
    reg_req      = '0;
    reg_req.read = 1'b1;
    reg_req.addr = REG_ADDR_W'(addr);
    tick(1);
    reg_req = '0;
    tick(gap - 1);
  endtask

  task automatic drain_readbacks();
    int unsigned waited = 0;
    while (pending_q.size() != 0 && waited < 1000) begin
      tick(1);
      waited++;
    end
    check(pending_q.size() == 0, $sformatf("%0d readbacks never arrived", pending_q.size()));
    pending_q = {};
  endtask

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

    model.count(C_CMD_INVALID, monitor.cmd_invalid);
    model.count(C_CMD_PROTOCOL, monitor.cmd_protocol);
    model.count(C_TRIG_LOST, monitor.trig_lost);
    model.count(C_EMPTY_EVENTS, monitor.empty_event);
    model.count(C_TRUNCATED, monitor.truncated);
    model.count(C_DUPLICATES, monitor.duplicate);
    model.count(C_WATCHDOG_EVENTS, monitor.watchdog);
    model.count(C_SEU_LOGIC, $countones(monitor.seu));
    model.loss = (model.loss + monitor.lost_hits) & 64'hFFFF_FFFF;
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
    model          = new(CORE_COLS, MAX_LATENCY);
    reg_req        = '0;
    monitor        = '0;
    pixcfg_rsp     = '0;
    readback_ready = 1'b1;
    foreach (adc_result[channel]) begin
      adc_result[channel] = ADC_W'($urandom);
      model.adc[channel]  = adc_result[channel];
    end
    tick(5);
    rst_n = 1'b1;
    tick(5);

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
    tick(10);
    $display("global_regs (CORE_COLS %0d, MAX_LATENCY %0d): %0d checks, %0d readbacks, %0d errors",
             CORE_COLS, MAX_LATENCY, checks, readbacks, errors);
    if (errors == 0 && checks > 1000 && readbacks > 1000) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: simulation did not finish");
  end

endmodule
