// Register map and register-file behaviour, modelled from the interface specification.
package omr_regs_model_pkg;

  import omr_pkg::*;

  typedef enum {
    ACCESS_RW,
    ACCESS_W,
    ACCESS_R
  } access_e;

  typedef struct {
    string           name;
    int              addr;
    access_e access;
    int              reset;
    int              mask;   // bits that hold a value and read back
  } reg_spec_t;

  typedef struct {
    string reg_name;
    string field;
    int    lsb;
    int    width;
  } field_spec_t;

  localparam int COUNTER_FIRST = 'h23;
  localparam int COUNTERS = 10;
  localparam string COUNTER_NAME[COUNTERS] = '{
      "SEU_REGS",
      "SEU_LOGIC",
      "CMD_INVALID",
      "CMD_PROTOCOL",
      "TRIG_LOST",
      "EMPTY_EVENTS",
      "TRUNCATED",
      "DUPLICATES",
      "WATCHDOG_EVENTS",
      "UNDEFINED"
  };

  // counter indices
  localparam int C_SEU_REGS = 0;
  localparam int C_SEU_LOGIC = 1;
  localparam int C_CMD_INVALID = 2;
  localparam int C_CMD_PROTOCOL = 3;
  localparam int C_TRIG_LOST = 4;
  localparam int C_EMPTY_EVENTS = 5;
  localparam int C_TRUNCATED = 6;
  localparam int C_DUPLICATES = 7;
  localparam int C_WATCHDOG_EVENTS = 8;
  localparam int C_UNDEFINED = 9;

  // REGISTER MAP
  function automatic void build_map(input int core_cols, input int max_latency,
                                    output reg_spec_t map[$]);
    map = {};
    map.push_back('{"LATENCY", 'h00, ACCESS_RW, max_latency, 'h01FF});
    map.push_back('{"FRONTEND", 'h01, ACCESS_RW, 'h005F, 'h01FF});
    map.push_back('{"EVENT_LIMIT", 'h02, ACCESS_RW, 0, 'hFFFF});
    map.push_back('{"WATCHDOG", 'h03, ACCESS_RW, 4000, 'hFFFF});
    map.push_back('{"LINK", 'h04, ACCESS_RW, 2, 'h0003});
    map.push_back('{"MARKER_PERIOD", 'h05, ACCESS_RW, 1024, 'hFFFF});
    map.push_back('{"SERVICE_SLOTS", 'h06, ACCESS_RW, 32, 'h00FF});
    map.push_back('{"STATUS_PERIOD", 'h07, ACCESS_RW, 0, 'hFFFF});
    map.push_back('{"CMD_LOCK", 'h08, ACCESS_RW, 'h0084, 'h00FF});
    map.push_back('{"CAL", 'h09, ACCESS_RW, 'h0010, 'h1FFF});
    map.push_back('{"ADC_ENABLE", 'h0A, ACCESS_RW, 0, 'h00FF});
    map.push_back('{"ADC_INTERVAL", 'h0B, ACCESS_RW, 0, 'hFFFF});
    for (int index = 0; index < 4; index++) begin
      int columns;
      columns = core_cols - 16 * index;
      if (columns < 0) columns = 0;
      if (columns > 16) columns = 16;
      map.push_back('{$sformatf("PIX_COLS_%0d", index), 'h10 + index, ACCESS_RW, 0,
                    (1 << columns) - 1});
    end
    map.push_back('{"PIX_ROW", 'h14, ACCESS_RW, 0, 'h01FF});
    map.push_back('{"PIX_MASK", 'h15, ACCESS_RW, 0, 'h00FF});
    map.push_back('{"PIX_DATA", 'h16, ACCESS_RW, 0, 'h0FFF});
    map.push_back('{"PIX_READ_COL", 'h17, ACCESS_RW, 0, 'h01FF});
    map.push_back('{"PIX_CMD", 'h18, ACCESS_W, 0, 'h0000});
    map.push_back('{"PIX_READ_DATA", 'h19, ACCESS_R, 0, 'h8FFF});
    map.push_back('{"PIX_FIELDS", 'h1A, ACCESS_RW, 0, 'h0FFF});
    map.push_back('{"STATUS", 'h20, ACCESS_R, 0, 'h0001});
    map.push_back('{"LOSS_LO", 'h21, ACCESS_R, 0, 'hFFFF});
    map.push_back('{"LOSS_HI", 'h22, ACCESS_R, 0, 'hFFFF});
    for (int index = 0; index < COUNTERS; index++) begin
      map.push_back('{COUNTER_NAME[index], COUNTER_FIRST + index, ACCESS_R, 0, 'hFFFF});
    end
    map.push_back('{"L1ID", 'h2D, ACCESS_R, 0, 'hFFFF});
    map.push_back('{"BCID", 'h2E, ACCESS_R, 0, 'hFFFF});
    for (int index = 0; index < 8; index++) begin
      map.push_back('{$sformatf("ADC_RESULT_%0d", index), 'h30 + index, ACCESS_R, 0, 'h0FFF});
    end
  endfunction

  // FIELDS
  function automatic void build_fields(output field_spec_t fields[$]);
    fields = {};
    fields.push_back('{"LATENCY", "VALUE", 0, 9});
    fields.push_back('{"FRONTEND", "TOT_LIMIT", 0, 4});
    fields.push_back('{"FRONTEND", "TW_ENABLE", 4, 1});
    fields.push_back('{"FRONTEND", "TW_THRESHOLD", 5, 4});
    fields.push_back('{"EVENT_LIMIT", "RECORDS", 0, 16});
    fields.push_back('{"WATCHDOG", "CROSSINGS", 0, 16});
    fields.push_back('{"LINK", "LANE_MODE", 0, 2});
    fields.push_back('{"MARKER_PERIOD", "SLOTS", 0, 16});
    fields.push_back('{"SERVICE_SLOTS", "BLOCKS", 0, 8});
    fields.push_back('{"STATUS_PERIOD", "CROSSINGS", 0, 16});
    fields.push_back('{"CMD_LOCK", "LOCK_SYNCS", 0, 4});
    fields.push_back('{"CMD_LOCK", "UNLOCK_INVALIDS", 4, 4});
    fields.push_back('{"CAL", "DELAY", 0, 8});
    fields.push_back('{"CAL", "FINE_DELAY", 8, 5});
    fields.push_back('{"ADC_ENABLE", "CHANNELS", 0, 8});
    fields.push_back('{"ADC_INTERVAL", "CROSSINGS", 0, 16});
    fields.push_back('{"PIX_ROW", "ROW", 0, 9});
    fields.push_back('{"PIX_MASK", "COLUMNS", 0, 8});
    fields.push_back('{"PIX", "THRESHOLD_TRIM", 0, 5});
    fields.push_back('{"PIX", "FEEDBACK_TRIM", 5, 4});
    fields.push_back('{"PIX", "ENABLE", 9, 1});
    fields.push_back('{"PIX", "INJECT", 10, 1});
    fields.push_back('{"PIX", "HIT_OR", 11, 1});
    fields.push_back('{"PIX_READ_COL", "COLUMN", 0, 9});
    fields.push_back('{"PIX_CMD", "WRITE", 0, 1});
    fields.push_back('{"PIX_CMD", "READ", 1, 1});
    fields.push_back('{"PIX_READ_DATA", "CONFIG", 0, 12});
    fields.push_back('{"PIX_READ_DATA", "VALID", 15, 1});
    fields.push_back('{"PIX_FIELDS", "FIELDS", 0, 12});
    fields.push_back('{"STATUS", "CMD_LOCK", 0, 1});
    fields.push_back('{"ADC_RESULT", "VALUE", 0, 12});
  endfunction

  // REGISTER FILE MODEL
  class regs_model;
    int              core_cols;
    int              max_latency;
    reg_spec_t       map                                     [       $];
    int              index_of[int];  // address to map entry
    int              stored[int];  // rw registers by address

    // live state seen through the read-only registers
    int              counter                                 [COUNTERS];
    longint unsigned loss;
    bit              locked;
    int              l1id;
    int              bcid;
    int              adc                                     [       8];
    int              pix_read_data;

    function new(int core_cols, int max_latency);
      this.core_cols   = core_cols;
      this.max_latency = max_latency;
      build_map(core_cols, max_latency, map);
      foreach (map[index]) index_of[map[index].addr] = index;
      reset();
    endfunction

    function void reset();
      foreach (map[index]) begin
        if (map[index].access == ACCESS_RW) stored[map[index].addr] = map[index].reset;
      end
      foreach (counter[index]) counter[index] = 0;
      loss          = 0;
      locked        = 0;
      l1id          = 0;
      bcid          = 0;
      pix_read_data = 0;
      foreach (adc[index]) adc[index] = 0;
    endfunction

    function bit defined(int addr);
      return index_of.exists(addr);
    endfunction

    function bit writable(int addr);
      return defined(addr) && map[index_of[addr]].access != ACCESS_R;
    endfunction

    function void count(int index, int amount);
      counter[index] += amount;
      if (counter[index] > 'hFFFF) counter[index] = 'hFFFF;
    endfunction

    // Returns 1 for a write that the register file must count as undefined.
    function bit write(int addr, int data);
      int value;
      if (!writable(addr)) begin
        count(C_UNDEFINED, 1);
        return 1;
      end
      if (map[index_of[addr]].access == ACCESS_W) return 0;
      value = data & 'hFFFF;
      if (addr == 'h00) begin
        if (value < 16) value = 16;
        if (value > max_latency) value = max_latency;
      end
      if (addr == 'h04 && (value & 3) == 3) value = 2;
      stored[addr] = value & map[index_of[addr]].mask;
      return 0;
    endfunction

    // Value a read returns now. An undefined read counts after its value is taken.
    function int read(int addr);
      int value;
      if (!defined(addr)) begin
        count(C_UNDEFINED, 1);
        return 0;
      end
      case (map[index_of[addr]].access)
        ACCESS_RW: value = stored[addr];
        ACCESS_W:  value = 0;
        default: begin
          if (addr == 'h19) value = pix_read_data;
          else if (addr == 'h20) value = locked;
          else if (addr == 'h21) value = int'(loss & 'hFFFF);
          else if (addr == 'h22) value = int'((loss >> 16) & 'hFFFF);
          else if (addr >= COUNTER_FIRST && addr < COUNTER_FIRST + COUNTERS)
            value = counter[addr-COUNTER_FIRST];
          else if (addr == 'h2D) value = l1id;
          else if (addr == 'h2E) value = bcid;
          else value = adc[addr-'h30];
        end
      endcase
      return value & 'hFFFF;
    endfunction

    function logic [MAX_CORE_COLS-1:0] column_mask();
      logic [63:0] wide;
      wide = {16'(stored['h13]), 16'(stored['h12]), 16'(stored['h11]), 16'(stored['h10])};
      return wide[MAX_CORE_COLS-1:0];
    endfunction

    // Configuration the units must see, from the field positions of the map.
    function omr_cfg_t cfg();
      omr_cfg_t expected;
      expected                 = '0;
      expected.latency         = 9'(stored['h00]);
      expected.tot_limit       = 4'(stored['h01]);
      expected.tw_enable       = 1'(stored['h01] >> 4);
      expected.tw_threshold    = 4'(stored['h01] >> 5);
      expected.event_limit     = 16'(stored['h02]);
      expected.watchdog_limit  = 16'(stored['h03]);
      expected.lane_mode       = lane_mode_e'(2'(stored['h04]));
      expected.marker_period   = 16'(stored['h05]);
      expected.service_slots   = 8'(stored['h06]);
      expected.status_period   = 16'(stored['h07]);
      expected.lock_syncs      = 4'(stored['h08]);
      expected.unlock_invalids = 4'(stored['h08] >> 4);
      expected.cal_delay       = 8'(stored['h09]);
      expected.cal_fine_delay  = 5'(stored['h09] >> 8);
      expected.adc_enable      = 8'(stored['h0A]);
      expected.adc_interval    = 16'(stored['h0B]);
      return expected;
    endfunction
  endclass

endpackage
