// CLOCK AND RESET
logic        clk = 1'b0;
logic        rst_n;
int unsigned cycle = 0;

always #1.5625 clk = ~clk;

// Reset falls before the first clock edge, so the asynchronous clear acts at once.
initial begin
  rst_n = 1'b1;
  #0.5 rst_n = 1'b0;
end

always @(posedge clk) cycle <= cycle + 1;

// CHECKS
int checks = 0;
int errors = 0;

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

// Inputs quiet, ADC results random, then reset released.
task automatic start_bench();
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
endtask

// The model counts what the monitor input carries in this clock.
function automatic void count_monitor();
  model.count(C_CMD_INVALID, monitor.cmd_invalid);
  model.count(C_CMD_PROTOCOL, monitor.cmd_protocol);
  model.count(C_TRIG_LOST, monitor.trig_lost);
  model.count(C_EMPTY_EVENTS, monitor.empty_event);
  model.count(C_TRUNCATED, monitor.truncated);
  model.count(C_DUPLICATES, monitor.duplicate);
  model.count(C_WATCHDOG_EVENTS, monitor.watchdog);
  model.count(C_SEU_LOGIC, $countones(monitor.seu));
  model.loss = (model.loss + monitor.lost_hits) & 64'hFFFF_FFFF;
endfunction

// READBACK SCOREBOARD
localparam int unsigned READ_LATENCY_MAX = 8;  // clocks from read pulse to readback

typedef struct {
  readback_t   expected;
  int unsigned issued;
} pending_t;

pending_t pending_q                                                                    [$];
bit       timing_checked = 1'b1;  // readback latency is checked while ready stays high
bit       hold_ready = 1'b0;  // readback_ready held low, so a full queue drops reads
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

// REGISTER ACCESS
task automatic reg_write(input int addr, input int data, input int unsigned gap = 8);
  void'(model.write(addr, data));
  if (addr == 'h18 && (data & 2)) model.pix_read_data = 0;
  reg_req       = '0;
  reg_req.write = 1'b1;
  reg_req.addr  = REG_ADDR_W'(addr);
  reg_req.data  = REG_DATA_W'(data);
  tick(1);
  reg_req = '0;
  if (gap > 1) tick(gap - 1);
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
  if (gap > 1) tick(gap - 1);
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

// VERDICT AND WATCHDOG
task automatic finish_test(input string summary, input bit enough);
  tick(10);
  $display("%s", summary);
  if (errors == 0 && enough) begin
    $display("TEST PASSED");
  end else begin
    $display("TEST FAILED");
  end
  $finish;
endtask

initial begin
  repeat (WATCHDOG_CYCLES) @(posedge clk);
  $fatal(1, "watchdog: simulation did not finish");
end
