// Triplicated register file with its counters, pixel commands and readback queue.
`include "omr_assert.svh"

module omr_global_regs
  import omr_pkg::*;
#(
    parameter int unsigned CORE_COLS   = 56,
    parameter int unsigned MAX_LATENCY = 500
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  reg_req_t                                   reg_req_i,
    output omr_cfg_t                                   cfg_o,
    input  omr_monitor_t                               monitor_i,
    input  logic         [ADC_CHANNELS-1:0][ADC_W-1:0] adc_result_i,
    input  pixcfg_rsp_t                                pixcfg_rsp_i,
    output pixcfg_req_t                                pixcfg_req_o,
    output logic                                       readback_valid_o,
    output readback_t                                  readback_o,
    input  logic                                       readback_ready_i,
    output status_t                                    status_o,
    output logic                                       seu_o
);

  `OMR_ASSERT_INIT(a_core_cols, CORE_COLS >= 1 && CORE_COLS <= MAX_CORE_COLS)
  `OMR_ASSERT_INIT(a_max_latency, MAX_LATENCY >= MIN_LATENCY && MAX_LATENCY <= MAX_LATENCY_LIMIT)

  // PLAIN READ-WRITE REGISTERS
  typedef enum int unsigned {
    RW_LATENCY,
    RW_FRONTEND,
    RW_EVENT_LIMIT,
    RW_WATCHDOG,
    RW_LINK,
    RW_MARKER_PERIOD,
    RW_SERVICE_SLOTS,
    RW_STATUS_PERIOD,
    RW_CMD_LOCK,
    RW_CAL,
    RW_ADC_ENABLE,
    RW_ADC_INTERVAL,
    RW_PIX_ROW,
    RW_PIX_MASK,
    RW_PIX_DATA,
    RW_PIX_READ_COL,
    RW_PIX_FIELDS,
    RW_REGS
  } rw_index_e;

  localparam logic [REG_ADDR_W-1:0] RW_ADDR[RW_REGS] = '{
      REG_LATENCY,
      REG_FRONTEND,
      REG_EVENT_LIMIT,
      REG_WATCHDOG,
      REG_LINK,
      REG_MARKER_PERIOD,
      REG_SERVICE_SLOTS,
      REG_STATUS_PERIOD,
      REG_CMD_LOCK,
      REG_CAL,
      REG_ADC_ENABLE,
      REG_ADC_INTERVAL,
      REG_PIX_ROW,
      REG_PIX_MASK,
      REG_PIX_DATA,
      REG_PIX_READ_COL,
      REG_PIX_FIELDS
  };

  localparam int unsigned RW_WIDTH[RW_REGS] = '{
      LATENCY_W,
      2 * TOT_W + 1,
      COUNT_W,
      16,
      2,
      16,
      8,
      16,
      8,
      8 + CAL_FINE_W,
      ADC_CHANNELS,
      16,
      PIX_ROW_W,
      CORE_SIZE,
      PIXEL_CFG_W,
      PIX_COL_W,
      PIXEL_CFG_W
  };

  localparam logic [REG_DATA_W-1:0] RW_RESET[RW_REGS] = '{
      REG_DATA_W'(MAX_LATENCY),
      16'h005F,
      16'd0,
      16'd4000,
      16'd2,
      16'd1024,
      16'd32,
      16'd0,
      16'h0084,
      16'h0010,
      16'd0,
      16'd0,
      16'd0,
      16'd0,
      16'd0,
      16'd0,
      16'd0
  };

  // COUNTERS, IN ADDRESS ORDER FROM SEU_REGS
  typedef enum int unsigned {
    CNT_SEU_REGS,
    CNT_SEU_LOGIC,
    CNT_CMD_INVALID,
    CNT_CMD_PROTOCOL,
    CNT_TRIG_LOST,
    CNT_EMPTY_EVENTS,
    CNT_TRUNCATED,
    CNT_DUPLICATES,
    CNT_WATCHDOG_EVENTS,
    CNT_UNDEFINED,
    COUNTERS
  } counter_index_e;

  localparam int unsigned COUNTER_W = 16;
  localparam int unsigned LOSS_COUNT_W = 32;
  localparam int unsigned COLS_REGS = 4;
  localparam int unsigned COLS_PER_REG = 16;
  localparam int unsigned PAGES = 4;  // 16 addresses each, 0x00 to 0x3F
  localparam int unsigned PAGE_SIZE = 16;
  localparam int unsigned QUEUE_PTR_W = $clog2(READBACK_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = $clog2(READBACK_DEPTH + 1);

  // register file instances that report corrections
  localparam int unsigned TMR_REGS = RW_REGS + COUNTERS + 4;
  localparam int unsigned SEU_COUNT_W = $clog2(TMR_REGS + 1);

  typedef struct packed {
    logic [QUEUE_PTR_W-1:0]   write_ptr;
    logic [QUEUE_PTR_W-1:0]   read_ptr;
    logic [QUEUE_COUNT_W-1:0] count;
  } queue_state_t;

  typedef struct packed {
    logic       valid;
    pixel_cfg_t data;
  } read_data_t;

  // REQUEST STAGE
  reg_req_t     request_q;
  omr_monitor_t monitor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
      monitor_q <= '0;
    end else begin
      request_q <= reg_req_i;
      monitor_q <= monitor_i;
    end
  end

  // WRITE DECODE
  logic [  RW_REGS-1:0]                 rw_write;
  logic [  RW_REGS-1:0][REG_DATA_W-1:0] rw_write_data;
  logic [  RW_REGS-1:0][REG_DATA_W-1:0] rw_value;
  logic [  RW_REGS-1:0]                 rw_corrected;
  logic [COLS_REGS-1:0]                 cols_write;
  logic                                 pix_cmd_write;
  logic                                 write_undefined;

  always_comb begin
    for (int index = 0; index < RW_REGS; index++) begin
      rw_write[index]      = request_q.write && (request_q.addr == RW_ADDR[index]);
      rw_write_data[index] = request_q.data;
    end
    for (int index = 0; index < COLS_REGS; index++) begin
      cols_write[index] = request_q.write &&
          (request_q.addr == REG_PIX_COLS_0 + REG_ADDR_W'(index));
    end
    pix_cmd_write   = request_q.write && (request_q.addr == REG_PIX_CMD);
    write_undefined = request_q.write && !(|rw_write || |cols_write || pix_cmd_write);

    // Clamp on the whole written word, so 512 stores the maximum and not 0.
    if (request_q.data < REG_DATA_W'(MIN_LATENCY)) begin
      rw_write_data[RW_LATENCY] = REG_DATA_W'(MIN_LATENCY);
    end else if (request_q.data > REG_DATA_W'(MAX_LATENCY)) begin
      rw_write_data[RW_LATENCY] = REG_DATA_W'(MAX_LATENCY);
    end

    // Lane mode 3 has no meaning and is stored as four lanes.
    if (request_q.data[1:0] == 2'd3) begin
      rw_write_data[RW_LINK] = REG_DATA_W'(LANES_FOUR);
    end
  end

  // PLAIN READ-WRITE STORAGE
  for (genvar index = 0; index < RW_REGS; index++) begin : g_rw
    localparam int unsigned WIDTH = RW_WIDTH[index];
    logic [WIDTH-1:0] value;

    omr_tmr_reg #(
        .WIDTH      (WIDTH),
        .RESET_VALUE(RW_RESET[index][WIDTH-1:0])
    ) u_reg (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .en_i       (rw_write[index]),
        .d_i        (rw_write_data[index][WIDTH-1:0]),
        .q_o        (value),
        .corrected_o(rw_corrected[index])
    );

    assign rw_value[index] = REG_DATA_W'(value);
  end

  // CORE-COLUMN MASK
  // Only CORE_COLS bits are stored. The rest of PIX_COLS_0 to _3 reads as zero.
  logic [COLS_REGS*COLS_PER_REG-1:0] cols_wide;
  logic [             CORE_COLS-1:0] cols_value;
  logic [             CORE_COLS-1:0] cols_next;
  logic                              cols_corrected;

  assign cols_wide = (COLS_REGS * COLS_PER_REG)'(cols_value);

  always_comb begin
    for (int column = 0; column < CORE_COLS; column++) begin
      cols_next[column] = cols_write[column/COLS_PER_REG] ?
          request_q.data[column%COLS_PER_REG] : cols_value[column];
    end
  end

  omr_tmr_reg #(
      .WIDTH      (CORE_COLS),
      .RESET_VALUE('0)
  ) u_pix_cols (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (|cols_write),
      .d_i        (cols_next),
      .q_o        (cols_value),
      .corrected_o(cols_corrected)
  );

  // PIXEL COMMANDS
  // A PIX_CMD of 3 sends the write first and the read on the next clock.
  logic        pix_write_issue;
  logic        pix_read_issue;
  logic        read_follows_q;
  pixcfg_req_t pixcfg_req_q;
  pixcfg_req_t pixcfg_req_d;

  assign pix_write_issue = pix_cmd_write && request_q.data[0];
  assign pix_read_issue = (pix_cmd_write && request_q.data[1] && !request_q.data[0]) ||
      read_follows_q;

  always_comb begin
    pixcfg_req_d             = '0;
    pixcfg_req_d.column_mask = MAX_CORE_COLS'(cols_value);
    pixcfg_req_d.pixel_mask  = rw_value[RW_PIX_MASK][CORE_SIZE-1:0];
    pixcfg_req_d.row         = rw_value[RW_PIX_ROW][PIX_ROW_W-1:0];
    pixcfg_req_d.read_column = rw_value[RW_PIX_READ_COL][PIX_COL_W-1:0];
    pixcfg_req_d.field_mask  = rw_value[RW_PIX_FIELDS][PIXEL_CFG_W-1:0];
    pixcfg_req_d.data        = pixel_cfg_t'(rw_value[RW_PIX_DATA][PIXEL_CFG_W-1:0]);
    if (pix_write_issue) begin
      pixcfg_req_d.op = PIXCFG_WRITE;
    end else if (pix_read_issue) begin
      pixcfg_req_d.op = PIXCFG_READ;
    end else begin
      pixcfg_req_d.op = PIXCFG_NONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_follows_q <= 1'b0;
      pixcfg_req_q   <= '0;
    end else begin
      read_follows_q <= pix_write_issue && request_q.data[1];
      pixcfg_req_q   <= pixcfg_req_d;
    end
  end

  assign pixcfg_req_o = pixcfg_req_q;

  // PIXEL READ DATA
  read_data_t read_data_value;
  read_data_t read_data_next;
  logic       read_data_corrected;

  always_comb begin
    read_data_next = '0;
    if (!pix_read_issue) begin
      read_data_next.valid = 1'b1;
      read_data_next.data  = pixcfg_rsp_i.data;
    end
  end

  omr_tmr_reg #(
      .WIDTH      ($bits(read_data_t)),
      .RESET_VALUE('0)
  ) u_pix_read_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (pix_read_issue || pixcfg_rsp_i.valid),
      .d_i        (read_data_next),
      .q_o        (read_data_value),
      .corrected_o(read_data_corrected)
  );

  // EVENT COUNTERS
  // Every counter is triplicated and rewritten each clock from its voted value,
  // which also scrubs it.
  logic [   COUNTERS-1:0][  COUNTER_W-1:0] counter_value;
  logic [   COUNTERS-1:0][SEU_COUNT_W-1:0] counter_increment;
  logic [   COUNTERS-1:0]                  counter_corrected;
  logic [SEU_COUNT_W-1:0]                  seu_regs_count_q;
  logic                                    queue_drop;
  logic                                    read_undefined;

  always_comb begin
    counter_increment                      = '0;
    counter_increment[CNT_SEU_REGS]        = seu_regs_count_q;
    counter_increment[CNT_CMD_INVALID]     = SEU_COUNT_W'(monitor_q.cmd_invalid);
    counter_increment[CNT_CMD_PROTOCOL]    = SEU_COUNT_W'(monitor_q.cmd_protocol);
    counter_increment[CNT_TRIG_LOST]       = SEU_COUNT_W'(monitor_q.trig_lost);
    counter_increment[CNT_EMPTY_EVENTS]    = SEU_COUNT_W'(monitor_q.empty_event);
    counter_increment[CNT_TRUNCATED]       = SEU_COUNT_W'(monitor_q.truncated);
    counter_increment[CNT_DUPLICATES]      = SEU_COUNT_W'(monitor_q.duplicate);
    counter_increment[CNT_WATCHDOG_EVENTS] = SEU_COUNT_W'(monitor_q.watchdog);
    counter_increment[CNT_UNDEFINED]       = SEU_COUNT_W'(write_undefined);

    // second sources
    counter_increment[CNT_CMD_PROTOCOL] += SEU_COUNT_W'(queue_drop);
    counter_increment[CNT_UNDEFINED] += SEU_COUNT_W'(read_undefined);
    for (int source = 0; source < SEU_SOURCES; source++) begin
      counter_increment[CNT_SEU_LOGIC] += SEU_COUNT_W'(monitor_q.seu[source]);
    end
  end

  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    logic [  COUNTER_W:0] sum;
    logic [COUNTER_W-1:0] next;

    assign sum = (COUNTER_W + 1)'(counter_value[index]) +
        (COUNTER_W + 1)'(counter_increment[index]);
    assign next = sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];

    omr_tmr_reg #(
        .WIDTH      (COUNTER_W),
        .RESET_VALUE('0)
    ) u_count (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .en_i       (1'b1),
        .d_i        (next),
        .q_o        (counter_value[index]),
        .corrected_o(counter_corrected[index])
    );
  end

  // LOST-HIT COUNTER
  logic [LOSS_COUNT_W-1:0] loss_value;
  logic                    loss_corrected;

  omr_tmr_reg #(
      .WIDTH      (LOSS_COUNT_W),
      .RESET_VALUE('0)
  ) u_loss (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (loss_value + LOSS_COUNT_W'(monitor_q.lost_hits)),
      .q_o        (loss_value),
      .corrected_o(loss_corrected)
  );

  // READ TABLE
  logic [PAGES-1:0][PAGE_SIZE-1:0][REG_DATA_W-1:0] read_table;
  logic [PAGES-1:0][PAGE_SIZE-1:0]                 read_defined;

  always_comb begin
    read_table   = '0;
    read_defined = '0;
    for (int index = 0; index < RW_REGS; index++) begin
      read_table[RW_ADDR[index][5:4]][RW_ADDR[index][3:0]]   = rw_value[index];
      read_defined[RW_ADDR[index][5:4]][RW_ADDR[index][3:0]] = 1'b1;
    end
    for (int index = 0; index < COLS_REGS; index++) begin
      read_table[1][index]   = cols_wide[index*COLS_PER_REG+:COLS_PER_REG];
      read_defined[1][index] = 1'b1;
    end
    read_defined[1][REG_PIX_CMD[3:0]] = 1'b1;
    read_table[1][REG_PIX_READ_DATA[3:0]] = {
      read_data_value.valid, {(REG_DATA_W - 1 - PIXEL_CFG_W) {1'b0}}, read_data_value.data
    };
    read_defined[1][REG_PIX_READ_DATA[3:0]] = 1'b1;

    read_table[2][REG_STATUS[3:0]] = REG_DATA_W'(monitor_q.cmd_locked);
    read_table[2][REG_LOSS_LO[3:0]] = loss_value[15:0];
    read_table[2][REG_LOSS_HI[3:0]] = loss_value[31:16];
    for (int index = 0; index < COUNTERS; index++) begin
      read_table[2][int'(REG_SEU_REGS[3:0])+index] = counter_value[index];
    end
    read_table[2][REG_L1ID[3:0]] = monitor_q.l1id;
    read_table[2][REG_BCID[3:0]] = monitor_q.bcid;
    for (int index = int'(REG_STATUS[3:0]); index <= int'(REG_BCID[3:0]); index++) begin
      read_defined[2][index] = 1'b1;
    end

    for (int channel = 0; channel < ADC_CHANNELS; channel++) begin
      read_table[3][channel]   = REG_DATA_W'(adc_result_i[channel]);
      read_defined[3][channel] = 1'b1;
    end
  end

  // READ PIPELINE
  // The page select and the final mux sit in separate stages to keep the voter,
  // a 16-way mux and a 4-way mux out of one cycle.
  logic                                       page_valid_q;
  logic      [REG_ADDR_W-1:0]                 page_addr_q;
  logic      [     PAGES-1:0][REG_DATA_W-1:0] page_data_q;
  logic      [     PAGES-1:0]                 page_defined_q;
  logic                                       read_valid_q;
  logic                                       read_undefined_q;
  readback_t                                  read_result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_valid_q <= 1'b0;
      read_valid_q <= 1'b0;
    end else begin
      page_valid_q <= request_q.read;
      read_valid_q <= page_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    page_addr_q <= request_q.addr;
    for (int page = 0; page < PAGES; page++) begin
      page_data_q[page]    <= read_table[page][request_q.addr[3:0]];
      page_defined_q[page] <= read_defined[page][request_q.addr[3:0]];
    end

    read_result_q.addr <= page_addr_q;
    read_undefined_q   <= 1'b1;
    read_result_q.data <= '0;
    if (page_addr_q[7:6] == 2'b00 && page_defined_q[page_addr_q[5:4]]) begin
      read_undefined_q   <= 1'b0;
      read_result_q.data <= page_data_q[page_addr_q[5:4]];
    end
  end

  assign read_undefined = read_valid_q && read_undefined_q;

  // READBACK QUEUE
  // The pointers are triplicated, the entries are data and are not.
  readback_t    queue_q         [READBACK_DEPTH];
  queue_state_t queue_value;
  queue_state_t queue_next;
  logic         queue_corrected;
  logic         queue_full;
  logic         queue_push;
  logic         queue_pop;

  assign queue_full = (queue_value.count == QUEUE_COUNT_W'(READBACK_DEPTH));
  assign queue_push = read_valid_q && !queue_full;
  assign queue_drop = read_valid_q && queue_full;
  assign queue_pop  = readback_valid_o && readback_ready_i;

  always_comb begin
    queue_next = queue_value;
    if (queue_push) begin
      queue_next.write_ptr = queue_value.write_ptr + 1'b1;
    end
    if (queue_pop) begin
      queue_next.read_ptr = queue_value.read_ptr + 1'b1;
    end
    if (queue_push && !queue_pop) begin
      queue_next.count = queue_value.count + 1'b1;
    end else if (queue_pop && !queue_push) begin
      queue_next.count = queue_value.count - 1'b1;
    end
  end

  omr_tmr_reg #(
      .WIDTH      ($bits(queue_state_t)),
      .RESET_VALUE('0)
  ) u_queue_state (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (queue_push || queue_pop),
      .d_i        (queue_next),
      .q_o        (queue_value),
      .corrected_o(queue_corrected)
  );

  always_ff @(posedge clk_i) begin
    if (queue_push) begin
      queue_q[queue_value.write_ptr] <= read_result_q;
    end
  end

  assign readback_valid_o = (queue_value.count != '0);
  assign readback_o = queue_q[queue_value.read_ptr];

  // CORRECTION COUNT
  // Corrections are counted two clocks late, through a register and a popcount.
  logic [TMR_REGS-1:0] corrected;
  logic [TMR_REGS-1:0] corrected_q;
  logic                seu_q;

  assign corrected = {
    rw_corrected,
    counter_corrected,
    cols_corrected,
    read_data_corrected,
    loss_corrected,
    queue_corrected
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_q      <= '0;
      seu_regs_count_q <= '0;
      seu_q            <= 1'b0;
    end else begin
      corrected_q      <= corrected;
      seu_regs_count_q <= SEU_COUNT_W'($countones(corrected_q));
      seu_q            <= |corrected;
    end
  end

  assign seu_o = seu_q;

  // CONFIGURATION OUTPUT
  always_comb begin
    cfg_o                 = '0;
    cfg_o.latency         = rw_value[RW_LATENCY][LATENCY_W-1:0];
    cfg_o.tot_limit       = rw_value[RW_FRONTEND][TOT_W-1:0];
    cfg_o.tw_enable       = rw_value[RW_FRONTEND][TOT_W];
    cfg_o.tw_threshold    = rw_value[RW_FRONTEND][2*TOT_W:TOT_W+1];
    cfg_o.event_limit     = rw_value[RW_EVENT_LIMIT][COUNT_W-1:0];
    cfg_o.watchdog_limit  = rw_value[RW_WATCHDOG];
    cfg_o.lane_mode       = lane_mode_e'(rw_value[RW_LINK][1:0]);
    cfg_o.marker_period   = rw_value[RW_MARKER_PERIOD];
    cfg_o.service_slots   = rw_value[RW_SERVICE_SLOTS][7:0];
    cfg_o.status_period   = rw_value[RW_STATUS_PERIOD];
    cfg_o.lock_syncs      = rw_value[RW_CMD_LOCK][3:0];
    cfg_o.unlock_invalids = rw_value[RW_CMD_LOCK][7:4];
    cfg_o.cal_delay       = rw_value[RW_CAL][7:0];
    cfg_o.cal_fine_delay  = rw_value[RW_CAL][8+:CAL_FINE_W];
    cfg_o.adc_enable      = rw_value[RW_ADC_ENABLE][ADC_CHANNELS-1:0];
    cfg_o.adc_interval    = rw_value[RW_ADC_INTERVAL];
  end

  // STATUS OUTPUT
  status_t status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q.cmd_locked <= monitor_q.cmd_locked;
      status_q.l1id       <= monitor_q.l1id;
      status_q.bcid       <= monitor_q.bcid;
      status_q.lost_hits  <= loss_value[15:0];
    end
  end

  assign status_o = status_q;

  // ASSERTIONS
  `OMR_ASSERT(a_request_exclusive, !(reg_req_i.write && reg_req_i.read), clk_i, rst_ni)
  `OMR_ASSERT(a_pix_cmd_spacing, !(pix_cmd_write && read_follows_q), clk_i, rst_ni)
  `OMR_ASSERT(a_queue_count, queue_value.count <= QUEUE_COUNT_W'(READBACK_DEPTH), clk_i, rst_ni)
  `OMR_ASSERT(a_readback_stable,
              readback_valid_o && !readback_ready_i |=> readback_valid_o && $stable(readback_o),
              clk_i, rst_ni)
  `OMR_ASSERT(a_latency_range,
              cfg_o.latency >= LATENCY_W'(MIN_LATENCY) && cfg_o.latency <= LATENCY_W'(MAX_LATENCY),
              clk_i, rst_ni)
  `OMR_ASSERT(a_lane_mode, cfg_o.lane_mode != lane_mode_e'(2'd3), clk_i, rst_ni)
  `OMR_ASSERT(a_pixcfg_read_pulse,
              pixcfg_req_o.op == PIXCFG_READ |=> pixcfg_req_o.op == PIXCFG_NONE, clk_i, rst_ni)
  `OMR_ASSERT(a_pixcfg_write_pulse,
              pixcfg_req_o.op == PIXCFG_WRITE |=> pixcfg_req_o.op != PIXCFG_WRITE, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_readback_valid_known, readback_valid_o, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_pixcfg_op_known, pixcfg_req_o.op, clk_i, rst_ni)

endmodule
