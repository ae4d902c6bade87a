// Shared widths, constants and transfer types of the readout chip.
package omr_pkg;

  // CLOCKING
  localparam int unsigned PHASES = 8;  // readout clocks per crossing
  localparam int unsigned PHASE_W = 3;
  localparam int unsigned BCAST_LATENCY = 8;  // spine launch to region, in clocks
  localparam logic [PHASE_W-1:0] SAMPLE_PHASE = PHASE_W'(5);  // discriminator sampling phase
  localparam int unsigned RESET_STAGES = 4;  // reset distribution after the synchronizer
  localparam int unsigned DECODE_DELAY = 2;  // decision strobe to command pulse, in clocks

  // CROSSING COUNTERS
  localparam int unsigned STAMP_W = 9;
  localparam int unsigned BCID_W = 16;
  localparam int unsigned L1ID_W = 16;
  localparam int unsigned LATENCY_W = 9;
  localparam int unsigned EXPIRY_MARGIN = 11;
  localparam int unsigned MIN_LATENCY = 16;
  localparam int unsigned MAX_LATENCY_LIMIT = 500;

  // COMMANDS AND TRIGGERS
  localparam int unsigned CHIP_ID_W = 3;
  localparam int unsigned TRIG_TAG_W = 5;
  localparam int unsigned PATTERN_W = 4;
  localparam int unsigned POS_W = 2;
  localparam int unsigned TAG_W = 6;  // internal tag, up to 64
  localparam int unsigned MAX_TAGS = 64;

  // MATRIX GEOMETRY
  localparam int unsigned CORE_SIZE = 8;  // pixels per core side
  localparam int unsigned REGIONS_PER_CORE = 16;
  localparam int unsigned REGION_W = 4;
  localparam int unsigned PIXELS_PER_REGION = 4;
  localparam int unsigned ROW_W = 6;  // core row
  localparam int unsigned COL_W = 6;  // core column
  localparam int unsigned PIX_ROW_W = 9;
  localparam int unsigned PIX_COL_W = 9;
  localparam int unsigned MAX_CORE_ROWS = 48;
  localparam int unsigned MAX_CORE_COLS = 56;

  // PIXEL FRONT END
  localparam int unsigned TOT_W = 4;
  localparam logic [TOT_W-1:0] TOT_OVERFLOW = 4'hF;
  localparam int unsigned STALE_WAIT = 32;  // crossings a token waits on one entry
  localparam int unsigned TOKEN_DELAY = 16;  // clocks from trigger broadcast to token

  // EVENT BUILDING AND LINK
  localparam int unsigned COUNT_W = 16;  // records per event
  localparam int unsigned BLOCK_W = 64;
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_WORD_W = 32;
  localparam int unsigned BLOCK_FIFO_DEPTH = 256;
  localparam int unsigned EOC_FIFO_DEPTH = 16;
  localparam int unsigned EVENT_FIFO_DEPTH = 64;
  localparam int unsigned FIFO_COUNT_W = $clog2(EVENT_FIFO_DEPTH + 1);  // event-order FIFO fill
  localparam int unsigned MIN_SERVICE_SLOTS = 16;
  localparam int unsigned READBACK_DEPTH = 16;

  // REGISTERS
  localparam int unsigned REG_ADDR_W = 8;
  localparam int unsigned REG_DATA_W = 16;
  localparam int unsigned ADC_CHANNELS = 8;
  localparam int unsigned ADC_W = 12;
  localparam int unsigned HIT_OR_GROUPS = 4;
  localparam int unsigned LOSS_DELAY = 3;  // crossings from a lost edge to the matrix loss output
  localparam int unsigned CAL_FINE_W = 5;

  // PIXEL CONFIGURATION
  typedef struct packed {
    logic       hit_or_en;
    logic       inject_en;
    logic       enable;
    logic [3:0] feedback_trim;
    logic [4:0] threshold_trim;
  } pixel_cfg_t;

  localparam int unsigned PIXEL_CFG_W = $bits(pixel_cfg_t);

  // to the analog front end of one pixel
  typedef struct packed {
    logic       inject_en;
    logic [3:0] feedback_trim;
    logic [4:0] threshold_trim;
  } pixel_analog_t;

  typedef enum logic [1:0] {
    PIXCFG_NONE,
    PIXCFG_WRITE,
    PIXCFG_READ
  } pixcfg_op_e;

  typedef struct packed {
    pixcfg_op_e                  op;
    logic [MAX_CORE_COLS-1:0]    column_mask;  // core columns, write only
    logic [CORE_SIZE-1:0]        pixel_mask;  // pixel column inside the core column
    logic [PIX_ROW_W-1:0]        row;
    logic [PIX_COL_W-1:0]        read_column;
    logic [PIXEL_CFG_W-1:0]      field_mask;
    pixel_cfg_t                  data;
  } pixcfg_req_t;

  typedef struct packed {
    logic       valid;
    pixel_cfg_t data;
  } pixcfg_rsp_t;

  // BROADCAST TO THE MATRIX
  typedef struct packed {
    logic                 bx_strobe;  // last clock of a crossing
    logic [STAMP_W-1:0]   bx_stamp;  // stamp of that crossing
    logic                 sample_strobe;  // discriminator sampling clock, phase 5
    logic                 expire_valid;
    logic [STAMP_W-1:0]   expire_stamp;
    logic                 trig_valid;
    logic [STAMP_W-1:0]   trig_stamp;
    logic [TAG_W-1:0]     trig_tag;
    logic                 flush;  // watchdog recovery, clears the readout
    logic [TOT_W-1:0]     tot_limit;
    logic                 tw_enable;
    logic [TOT_W-1:0]     tw_threshold;
    pixcfg_req_t          pixcfg;
  } bcast_t;

  // Broadcast registers triplicate the timing fields and keep the setup fields single.
  typedef struct packed {
    logic                 bx_strobe;
    logic [STAMP_W-1:0]   bx_stamp;
    logic                 sample_strobe;
    logic                 expire_valid;
    logic [STAMP_W-1:0]   expire_stamp;
    logic                 trig_valid;
    logic [STAMP_W-1:0]   trig_stamp;
    logic [TAG_W-1:0]     trig_tag;
    logic                 flush;
  } bcast_timing_t;

  typedef struct packed {
    logic [TOT_W-1:0]     tot_limit;
    logic                 tw_enable;
    logic [TOT_W-1:0]     tw_threshold;
    pixcfg_req_t          pixcfg;
  } bcast_setup_t;

  function automatic bcast_t bcast_join(bcast_timing_t timing, bcast_setup_t setup);
    bcast_t bcast;
    bcast.bx_strobe     = timing.bx_strobe;
    bcast.bx_stamp      = timing.bx_stamp;
    bcast.sample_strobe = timing.sample_strobe;
    bcast.expire_valid  = timing.expire_valid;
    bcast.expire_stamp  = timing.expire_stamp;
    bcast.trig_valid    = timing.trig_valid;
    bcast.trig_stamp    = timing.trig_stamp;
    bcast.trig_tag      = timing.trig_tag;
    bcast.flush         = timing.flush;
    bcast.tot_limit     = setup.tot_limit;
    bcast.tw_enable     = setup.tw_enable;
    bcast.tw_threshold  = setup.tw_threshold;
    bcast.pixcfg        = setup.pixcfg;
    return bcast;
  endfunction

  // COLUMN INTERFACE
  typedef struct packed {
    logic                          token;
    logic                          stale;
    logic [TAG_W-1:0]              tag;
    logic [ROW_W-1:0]              core_row;
    logic [REGION_W-1:0]           region;
    logic [PIXELS_PER_REGION-1:0]  hit_map;
    logic [PIXELS_PER_REGION-1:0][TOT_W-1:0] tot;
  } col_word_t;

  localparam int unsigned LOSS_W = 12;  // lost hits per column per crossing

  // HIT-OR PATH
  // The loss bit rides the hit-OR chain one crossing behind the groups and is
  // never masked by the hit-OR enables.
  typedef struct packed {
    logic                     lost;  // an edge found no free entry
    logic [HIT_OR_GROUPS-1:0] group;
  } hit_or_t;

  // MERGE TREE
  typedef struct packed {
    logic                          token;
    logic                          stale;
    logic [TAG_W-1:0]              tag;
    logic [COL_W-1:0]              column;
    logic [ROW_W-1:0]              core_row;
    logic [REGION_W-1:0]           region;
    logic [PIXELS_PER_REGION-1:0]  hit_map;
    logic [PIXELS_PER_REGION-1:0][TOT_W-1:0] tot;
  } tree_word_t;

  // slot 1 is valid only with slot 0, and nothing follows a token in a beat
  typedef struct packed {
    logic [1:0]            valid;
    tree_word_t [1:0]      word;
  } tree_beat_t;

  // EVENT DESCRIPTORS
  typedef struct packed {
    logic [L1ID_W-1:0]      l1id;
    logic [BCID_W-1:0]      bcid;
    logic [TRIG_TAG_W-1:0]  trigger_tag;
    logic [POS_W-1:0]       position;
    logic                   empty;  // no tag was free
    logic                   lost;  // a hit of the crossing may be lost
    logic [TAG_W-1:0]       tag;
    logic [L1ID_W-1:0]      run_count;  // events in the entry, one unless coalesced
  } event_desc_t;

  // EVENT BUILDER TO FORMATTER
  typedef enum logic [1:0] {
    EVT_HEADER,
    EVT_RECORDS,
    EVT_TRAILER
  } evt_kind_e;

  typedef struct packed {
    logic [L1ID_W-1:0]      l1id;
    logic [BCID_W-1:0]      bcid;
    logic [TRIG_TAG_W-1:0]  trigger_tag;
    logic [POS_W-1:0]       position;
    logic                   empty;
    logic                   coalesced;
    logic                   lost;
  } evt_header_t;

  typedef struct packed {
    logic [COL_W-1:0]                        column;
    logic [ROW_W-1:0]                        core_row;
    logic [REGION_W-1:0]                     region;
    logic [PIXELS_PER_REGION-1:0]            hit_map;
    logic [PIXELS_PER_REGION-1:0][TOT_W-1:0] tot;
  } pix_record_t;

  typedef struct packed {
    logic [COUNT_W-1:0]  count;
    logic                truncated;
    logic                duplicate;
    logic                timeout;
    logic                stale;
    logic                tag_error;
  } evt_trailer_t;

  typedef struct packed {
    evt_kind_e            kind;
    logic [1:0]           valid;  // records in this beat, slot 0 first
    pix_record_t [1:0]    record;
    evt_header_t          header;
    evt_trailer_t         trailer;
  } evt_beat_t;

  // BLOCKS
  typedef struct packed {
    logic                control;  // sync header 10 when set, 01 otherwise
    logic [BLOCK_W-1:0]  payload;
  } block_t;

  typedef enum logic [7:0] {
    BLK_IDLE     = 8'h1E,
    BLK_MARKER   = 8'h4B,
    BLK_HEADER   = 8'h78,
    BLK_TRAILER  = 8'h87,
    BLK_READBACK = 8'h99,
    BLK_STATUS   = 8'hAA
  } block_type_e;

  localparam logic [1:0] SYNC_DATA = 2'b01;
  localparam logic [1:0] SYNC_CONTROL = 2'b10;

  typedef enum logic [1:0] {
    LANES_ONE  = 2'd0,
    LANES_TWO  = 2'd1,
    LANES_FOUR = 2'd2
  } lane_mode_e;

  // REGISTER ACCESS
  typedef struct packed {
    logic                   write;
    logic                   read;
    logic [REG_ADDR_W-1:0]  addr;
    logic [REG_DATA_W-1:0]  data;
  } reg_req_t;

  typedef struct packed {
    logic [REG_ADDR_W-1:0]  addr;
    logic [REG_DATA_W-1:0]  data;
  } readback_t;

  // REGISTER MAP
  localparam logic [REG_ADDR_W-1:0] REG_LATENCY = 8'h00;
  localparam logic [REG_ADDR_W-1:0] REG_FRONTEND = 8'h01;
  localparam logic [REG_ADDR_W-1:0] REG_EVENT_LIMIT = 8'h02;
  localparam logic [REG_ADDR_W-1:0] REG_WATCHDOG = 8'h03;
  localparam logic [REG_ADDR_W-1:0] REG_LINK = 8'h04;
  localparam logic [REG_ADDR_W-1:0] REG_MARKER_PERIOD = 8'h05;
  localparam logic [REG_ADDR_W-1:0] REG_SERVICE_SLOTS = 8'h06;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS_PERIOD = 8'h07;
  localparam logic [REG_ADDR_W-1:0] REG_CMD_LOCK = 8'h08;
  localparam logic [REG_ADDR_W-1:0] REG_CAL = 8'h09;
  localparam logic [REG_ADDR_W-1:0] REG_ADC_ENABLE = 8'h0A;
  localparam logic [REG_ADDR_W-1:0] REG_ADC_INTERVAL = 8'h0B;
  localparam logic [REG_ADDR_W-1:0] REG_PIX_COLS_0 = 8'h10;
  localparam logic [REG_ADDR_W-1:0] REG_PIX_COLS_1 = 8'h11;
  localparam logic [REG_ADDR_W-1:0] REG_PIX_COLS_2 = 8'h12;
  localparam logic [REG_ADDR_W-1:0] REG_PIX_COLS_3 = 8'h13;
  localparam logic [REG_ADDR_W-1:0] REG_PIX_ROW = 8'h14;
  localparam logic [REG_ADDR_W-1:0] REG_PIX_MASK = 8'h15;
  localparam logic [REG_ADDR_W-1:0] REG_PIX_DATA = 8'h16;
  localparam logic [REG_ADDR_W-1:0] REG_PIX_READ_COL = 8'h17;
  localparam logic [REG_ADDR_W-1:0] REG_PIX_CMD = 8'h18;
  localparam logic [REG_ADDR_W-1:0] REG_PIX_READ_DATA = 8'h19;
  localparam logic [REG_ADDR_W-1:0] REG_PIX_FIELDS = 8'h1A;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS = 8'h20;
  localparam logic [REG_ADDR_W-1:0] REG_LOSS_LO = 8'h21;
  localparam logic [REG_ADDR_W-1:0] REG_LOSS_HI = 8'h22;
  localparam logic [REG_ADDR_W-1:0] REG_SEU_REGS = 8'h23;
  localparam logic [REG_ADDR_W-1:0] REG_SEU_LOGIC = 8'h24;
  localparam logic [REG_ADDR_W-1:0] REG_CMD_INVALID = 8'h25;
  localparam logic [REG_ADDR_W-1:0] REG_CMD_PROTOCOL = 8'h26;
  localparam logic [REG_ADDR_W-1:0] REG_TRIG_LOST = 8'h27;
  localparam logic [REG_ADDR_W-1:0] REG_EMPTY_EVENTS = 8'h28;
  localparam logic [REG_ADDR_W-1:0] REG_TRUNCATED = 8'h29;
  localparam logic [REG_ADDR_W-1:0] REG_DUPLICATES = 8'h2A;
  localparam logic [REG_ADDR_W-1:0] REG_WATCHDOG_EVENTS = 8'h2B;
  localparam logic [REG_ADDR_W-1:0] REG_UNDEFINED = 8'h2C;
  localparam logic [REG_ADDR_W-1:0] REG_L1ID = 8'h2D;
  localparam logic [REG_ADDR_W-1:0] REG_BCID = 8'h2E;
  localparam logic [REG_ADDR_W-1:0] REG_ADC_RESULT_0 = 8'h30;

  // CONFIGURATION SEEN BY THE UNITS
  typedef struct packed {
    logic [LATENCY_W-1:0]       latency;
    logic [TOT_W-1:0]           tot_limit;
    logic                       tw_enable;
    logic [TOT_W-1:0]           tw_threshold;
    logic [COUNT_W-1:0]         event_limit;
    logic [15:0]                watchdog_limit;
    lane_mode_e                 lane_mode;
    logic [15:0]                marker_period;
    logic [7:0]                 service_slots;
    logic [15:0]                status_period;
    logic [3:0]                 lock_syncs;
    logic [3:0]                 unlock_invalids;
    logic [7:0]                 cal_delay;
    logic [CAL_FINE_W-1:0]      cal_fine_delay;
    logic [ADC_CHANNELS-1:0]    adc_enable;
    logic [15:0]                adc_interval;
  } omr_cfg_t;

  // MONITORING INTO THE REGISTER FILE
  localparam int unsigned SEU_SOURCES = 5;  // decoder, trigger manager, event builder, matrix, readout tree
  localparam int unsigned LOSS_SUM_W = 18;  // lost hits summed over the columns, per clock

  typedef struct packed {
    logic                   cmd_locked;
    logic                   cmd_invalid;  // one-clock event pulses
    logic                   cmd_protocol;
    logic                   trig_lost;
    logic                   empty_event;
    logic                   truncated;
    logic                   duplicate;
    logic                   watchdog;
    logic [SEU_SOURCES-1:0] seu;
    logic [LOSS_SUM_W-1:0]  lost_hits;
    logic [L1ID_W-1:0]      l1id;
    logic [BCID_W-1:0]      bcid;
  } omr_monitor_t;

  // FIELDS OF THE STATUS BLOCK
  typedef struct packed {
    logic                   cmd_locked;
    logic [L1ID_W-1:0]      l1id;
    logic [BCID_W-1:0]      bcid;
    logic [15:0]            lost_hits;
  } status_t;

endpackage
