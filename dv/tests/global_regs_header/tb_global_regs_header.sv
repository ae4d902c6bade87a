// The C register header against the register map, the package and the register file.
`timescale 1ns / 1ps

module tb_global_regs_header;

  import omr_pkg::*;
  import omr_regs_model_pkg::*;

  localparam int unsigned CORE_COLS = 56;
  localparam int unsigned MAX_LATENCY = 500;
  localparam int unsigned WATCHDOG_CYCLES = 100_000;

  import "DPI-C" function int omr_header_regs();
  import "DPI-C" function string omr_header_reg_name(input int index);
  import "DPI-C" function int omr_header_reg_addr(input int index);
  import "DPI-C" function int omr_header_reg_reset(input int index);
  import "DPI-C" function int omr_header_fields();
  import "DPI-C" function string omr_header_field_reg(input int index);
  import "DPI-C" function string omr_header_field_name(input int index);
  import "DPI-C" function int omr_header_field_shift(input int index);
  import "DPI-C" function int omr_header_field_mask(input int index);
  import "DPI-C" function int omr_header_constant(input int index);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   checks = 0;
  int   errors = 0;

  always #1.5625 clk = ~clk;

  // DEVICE UNDER TEST
  reg_req_t                                  reg_req;
  omr_cfg_t                                  cfg;
  logic        [ADC_CHANNELS-1:0][ADC_W-1:0] adc_result;
  pixcfg_req_t                               pixcfg_req;
  logic                                      readback_valid;
  readback_t                                 readback;
  status_t                                   status;
  logic                                      seu;

  assign adc_result = '0;

  omr_global_regs #(
      .CORE_COLS  (CORE_COLS),
      .MAX_LATENCY(MAX_LATENCY)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .reg_req_i       (reg_req),
      .cfg_o           (cfg),
      .monitor_i       ('0),
      .adc_result_i    (adc_result),
      .pixcfg_rsp_i    ('0),
      .pixcfg_req_o    (pixcfg_req),
      .readback_valid_o(readback_valid),
      .readback_o      (readback),
      .readback_ready_i(1'b1),
      .status_o        (status),
      .seu_o           (seu)
  );

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) $display("ERROR: %s", what);
    end
  endtask

  // One access through the request port, returning the readback of a read.
  task automatic access (input bit write, input int addr, input int data, output int value);
    int unsigned waited = 0;
    @(negedge clk);
    reg_req       = '0;
    reg_req.write = write;
    reg_req.read  = !write;
    reg_req.addr  = REG_ADDR_W'(addr);
    reg_req.data  = REG_DATA_W'(data);
    @(negedge clk);
    reg_req = '0;
    value   = -1;
    if (!write) begin
      while (!readback_valid && waited < 16) begin
        @(negedge clk);
        waited++;
      end
      check(readback_valid && int'(readback.addr) == addr, $sformatf(
            "readback of 0x%02h arrives", addr));
      value = int'(readback.data);
      @(negedge clk);
    end
    repeat (4) @(negedge clk);
  endtask

  regs_model   model;
  field_spec_t spec_fields [$];
  int          package_addr[string];
  int          header_index[string];

  initial begin
    int value;
    model = new(CORE_COLS, MAX_LATENCY);
    build_fields(spec_fields);
    reg_req                         = '0;

    package_addr["LATENCY"]         = REG_LATENCY;
    package_addr["FRONTEND"]        = REG_FRONTEND;
    package_addr["EVENT_LIMIT"]     = REG_EVENT_LIMIT;
    package_addr["WATCHDOG"]        = REG_WATCHDOG;
    package_addr["LINK"]            = REG_LINK;
    package_addr["MARKER_PERIOD"]   = REG_MARKER_PERIOD;
    package_addr["SERVICE_SLOTS"]   = REG_SERVICE_SLOTS;
    package_addr["STATUS_PERIOD"]   = REG_STATUS_PERIOD;
    package_addr["CMD_LOCK"]        = REG_CMD_LOCK;
    package_addr["CAL"]             = REG_CAL;
    package_addr["ADC_ENABLE"]      = REG_ADC_ENABLE;
    package_addr["ADC_INTERVAL"]    = REG_ADC_INTERVAL;
    package_addr["PIX_COLS_0"]      = REG_PIX_COLS_0;
    package_addr["PIX_COLS_1"]      = REG_PIX_COLS_1;
    package_addr["PIX_COLS_2"]      = REG_PIX_COLS_2;
    package_addr["PIX_COLS_3"]      = REG_PIX_COLS_3;
    package_addr["PIX_ROW"]         = REG_PIX_ROW;
    package_addr["PIX_MASK"]        = REG_PIX_MASK;
    package_addr["PIX_DATA"]        = REG_PIX_DATA;
    package_addr["PIX_READ_COL"]    = REG_PIX_READ_COL;
    package_addr["PIX_CMD"]         = REG_PIX_CMD;
    package_addr["PIX_READ_DATA"]   = REG_PIX_READ_DATA;
    package_addr["PIX_FIELDS"]      = REG_PIX_FIELDS;
    package_addr["STATUS"]          = REG_STATUS;
    package_addr["LOSS_LO"]         = REG_LOSS_LO;
    package_addr["LOSS_HI"]         = REG_LOSS_HI;
    package_addr["SEU_REGS"]        = REG_SEU_REGS;
    package_addr["SEU_LOGIC"]       = REG_SEU_LOGIC;
    package_addr["CMD_INVALID"]     = REG_CMD_INVALID;
    package_addr["CMD_PROTOCOL"]    = REG_CMD_PROTOCOL;
    package_addr["TRIG_LOST"]       = REG_TRIG_LOST;
    package_addr["EMPTY_EVENTS"]    = REG_EMPTY_EVENTS;
    package_addr["TRUNCATED"]       = REG_TRUNCATED;
    package_addr["DUPLICATES"]      = REG_DUPLICATES;
    package_addr["WATCHDOG_EVENTS"] = REG_WATCHDOG_EVENTS;
    package_addr["UNDEFINED"]       = REG_UNDEFINED;
    package_addr["L1ID"]            = REG_L1ID;
    package_addr["BCID"]            = REG_BCID;
    for (int channel = 0; channel < ADC_CHANNELS; channel++) begin
      package_addr[$sformatf("ADC_RESULT_%0d", channel)] = REG_ADC_RESULT_0 + channel;
    end

    // REGISTERS: NAME, ADDRESS, RESET
    for (int index = 0; index < omr_header_regs(); index++) begin
      string name;
      name = omr_header_reg_name(index);
      check(!header_index.exists(name), $sformatf("%s listed once in the header", name));
      header_index[name] = index;
    end
    check(header_index.size() == model.map.size(), $sformatf(
          "header has %0d registers, the map %0d", header_index.size(), model.map.size()));
    foreach (model.map[entry]) begin
      string name;
      int    index;
      name = model.map[entry].name;
      check(header_index.exists(name), $sformatf("%s in the header", name));
      if (header_index.exists(name)) begin
        index = header_index[name];
        check(
            omr_header_reg_addr(index) == model.map[entry].addr, $sformatf(
            "%s address 0x%02h, map 0x%02h", name, omr_header_reg_addr(index), model.map[entry].addr
            ));
        check(
            omr_header_reg_reset(index) == model.map[entry].reset, $sformatf(
            "%s reset 0x%04h, map 0x%04h", name, omr_header_reg_reset(index), model.map[entry].reset
            ));
        check(package_addr.exists(name) && package_addr[name] == omr_header_reg_addr(index),
              $sformatf("%s address agrees with omr_pkg", name));
      end
    end

    // FIELDS: POSITION AND WIDTH
    check(omr_header_fields() == spec_fields.size(), $sformatf(
          "header has %0d fields, the map %0d", omr_header_fields(), spec_fields.size()));
    for (int index = 0; index < omr_header_fields(); index++) begin
      string reg_name;
      string field_name;
      bit    found;
      reg_name   = omr_header_field_reg(index);
      field_name = omr_header_field_name(index);
      found      = 1'b0;
      foreach (spec_fields[entry]) begin
        if (spec_fields[entry].reg_name == reg_name && spec_fields[entry].field == field_name) begin
          found = 1'b1;
          check(omr_header_field_shift(index) == spec_fields[entry].lsb, $sformatf(
                "%s.%s shift %0d, map %0d",
                reg_name,
                field_name,
                omr_header_field_shift(
                    index
                ),
                spec_fields[entry].lsb
                ));
          check(omr_header_field_mask(index
                ) == (((1 << spec_fields[entry].width) - 1) << spec_fields[entry].lsb), $sformatf(
                "%s.%s mask 0x%04h", reg_name, field_name, omr_header_field_mask(index)));
        end
      end
      check(found, $sformatf("%s.%s in the map", reg_name, field_name));
    end

    // CONSTANTS
    check(omr_header_constant(0) == MIN_LATENCY, "latency minimum");
    check(omr_header_constant(1) == MAX_LATENCY_LIMIT, "latency maximum");
    check(omr_header_constant(2) == LANES_ONE, "one-lane mode");
    check(omr_header_constant(3) == LANES_TWO, "two-lane mode");
    check(omr_header_constant(4) == LANES_FOUR, "four-lane mode");
    check(omr_header_constant(5) == 7, "temperature channel");
    check(omr_header_constant(6) == ADC_CHANNELS, "ADC channels");
    check(omr_header_constant(7) == 16, "core columns per PIX_COLS register");
    check(omr_header_constant(8) == 'hFFFF, "counter maximum");
    check(omr_header_constant(9) == (1 << PIXEL_CFG_W) - 1, "pixel configuration mask");
    check(omr_header_constant(10) == REG_ADDR_W, "address width");
    check(omr_header_constant(11) == REG_DATA_W, "data width");
    check(omr_header_constant(12) == 'h13, "PIX_COLS(3)");

    // THE REGISTER FILE AGREES
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    foreach (model.map[entry]) begin
      access (1'b0, omr_header_reg_addr(header_index[model.map[entry].name]), 0, value);
      check(value == omr_header_reg_reset(header_index[model.map[entry].name]), $sformatf(
            "%s reads 0x%04h after reset", model.map[entry].name, value));
    end
    for (int index = 0; index < omr_header_fields(); index++) begin
      string reg_name;
      int    addr;
      reg_name = omr_header_field_reg(index);
      if (reg_name == "PIX") reg_name = "PIX_DATA";
      if (header_index.exists(
              reg_name
          ) && model.writable(
              package_addr[reg_name]
          ) && reg_name != "PIX_CMD") begin
        addr = omr_header_reg_addr(header_index[reg_name]);
        void'(model.write(addr, omr_header_field_mask(index)));
        access (1'b1, addr, omr_header_field_mask(index), value);
        access (1'b0, addr, 0, value);
        check(value == model.read(addr), $sformatf(
              "%s.%s all ones reads 0x%04h", reg_name, omr_header_field_name(index), value));
      end
    end

    $display("global_regs_header: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 200) begin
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
