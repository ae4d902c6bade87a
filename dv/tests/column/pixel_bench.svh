// MODEL CONSTANTS
localparam int unsigned EXPIRY = 24;  // crossings from a hit to its expiry
localparam int unsigned HISTORY = 64;  // crossings kept by the model
localparam longint RESPONSE_LIMIT = 64;
localparam int unsigned SAMPLE_LEAD = PHASES - 1 - SAMPLE_PHASE;  // sampling clock to strobe

// TRANSFER TYPES
typedef logic [PIXELS_PER_REGION-1:0][TOT_W-1:0] tot_t;

typedef struct {
  longint      edge_index;
  pixcfg_req_t request;
} command_t;

typedef struct {
  longint     issued;
  pixel_cfg_t data;
} response_t;

typedef struct {
  longint      crossing;
  int unsigned row;       // counted from ROW_BASE
  int unsigned col;
  int unsigned length;
} pulse_t;

typedef struct {
  longint             crossing;  // region crossing in which the broadcast arrives
  logic [STAMP_W-1:0] stamp;
  int unsigned        tag;
} trigger_t;

// PIXEL MODEL
pixel_cfg_t cfg[PIXEL_ROWS][PIXEL_COLS];
int unsigned remaining[PIXEL_ROWS][PIXEL_COLS];  // samples still high
bit sample_now[PIXEL_ROWS][PIXEL_COLS];
logic [TOT_W-1:0] pending_code[PIXEL_ROWS][PIXEL_COLS];  // code of the pulse under way
logic [TOT_W-1:0] tot_limit = '0;
pulse_t forced[$];
trigger_t trigger_queue[$];
command_t commands[$];
longint planned_crossing = 0;
longint first_crossing = 1;  // earliest crossing a trigger may name

// CROSSINGS AND TAGS
bit triggered[HISTORY];
logic [HIT_OR_GROUPS-1:0] hit_or_expected[HISTORY];
bit loss_expected[HISTORY];  // an edge of the crossing found its region full
int unsigned free_tags[$];
int unsigned trigger_percent = 0;
int unsigned ready_percent = 100;

function automatic logic [TOT_W-1:0] code_of(int unsigned length);
  int unsigned limit;
  limit = (tot_limit == '0) ? 15 : tot_limit;
  return (length < limit) ? TOT_W'(length) : TOT_OVERFLOW;
endfunction

function automatic int unsigned region_of(int unsigned row, int unsigned col);
  return 4 * ((row % CORE_SIZE) / 2) + (col % CORE_SIZE) / 2;
endfunction

function automatic int unsigned pixel_of(int unsigned row, int unsigned col);
  return 2 * (row % 2) + (col % 2);
endfunction

function automatic bit can_start(int unsigned row, int unsigned col);
  return remaining[row][col] == 0 && !sample_now[row][col];
endfunction

function automatic void start_pulse(int unsigned row, int unsigned col, int unsigned length);
  remaining[row][col] = length;
  pending_code[row][col] = code_of(length);
endfunction

// Pulses on a random half of a region's pixels, one in long_in of them long.
function automatic void pulse_region(int unsigned row, int unsigned col, int unsigned long_in);
  for (int pixel = 0; pixel < PIXELS_PER_REGION; pixel++) begin
    if ($urandom_range(0, 1) && can_start(row + pixel / 2, col + pixel % 2)) begin
      start_pulse(row + pixel / 2, col + pixel % 2, ($urandom_range(0, long_in - 1
                  ) == 0) ? $urandom_range(13, 18) : $urandom_range(1, 8));
    end
  end
endfunction

function automatic logic [HIT_OR_GROUPS-1:0] hit_or_groups();
  logic [HIT_OR_GROUPS-1:0] groups;
  groups = '0;
  for (int row = 0; row < PIXEL_ROWS; row++) begin
    for (int col = 0; col < PIXEL_COLS; col++) begin
      if (sample_now[row][col] && cfg[row][col].hit_or_en) begin
        groups[pixel_of(row, col)] = 1'b1;
      end
    end
  end
  return groups;
endfunction

function automatic void drive_discriminator();
  for (int row = 0; row < PIXEL_ROWS; row++) begin
    for (int col = 0; col < PIXEL_COLS; col++) begin
      discriminator[row][col] = sample_now[row][col];
    end
  end
endfunction

// FLUSH
// The periphery launches a flush with no tagged trigger on its way, so the
// bench holds new triggers from before the flush until the regions have
// acted on it. The regions act on edge flush_edge, LATENCY edges after the
// word that carries the flush.
bit          trigger_hold = 1'b0;
bit          flush_request = 1'b0;
longint      flush_edge = -1;
int unsigned flushes = 0;

task automatic flush_readout(int unsigned max_delay);
  trigger_hold = 1'b1;
  while (trigger_queue.size() != 0) @(negedge clk);
  repeat ($urandom_range(0, max_delay)) @(negedge clk);
  flush_request = 1'b1;
  while (flush_request) @(negedge clk);
  while (clock_count <= flush_edge) @(negedge clk);
  trigger_hold = 1'b0;
endtask

// At most one trigger per crossing, for a crossing that has not expired
function automatic void maybe_trigger(longint x);
  longint target;
  if (!trigger_hold && $urandom_range(0, 99) < trigger_percent && free_tags.size() != 0) begin
    target = x - $urandom_range(1, EXPIRY - 4);
    if (target >= first_crossing && !triggered[target%HISTORY]) begin
      issue_trigger(x + 1, target, free_tags.pop_front());
    end
  end
endfunction

function automatic void clear_model();
  for (int row = 0; row < PIXEL_ROWS; row++) begin
    for (int col = 0; col < PIXEL_COLS; col++) begin
      cfg[row][col] = '{enable: 1'b1, default: '0};
      remaining[row][col] = 0;
      sample_now[row][col] = 1'b0;
    end
  end
  for (int slot = 0; slot < HISTORY; slot++) begin
    triggered[slot] = 1'b0;
    hit_or_expected[slot] = '0;
    loss_expected[slot] = 1'b0;
  end
  free_tags.delete();
  for (int tag = 0; tag < NUM_TAGS; tag++) begin
    free_tags.push_back(tag);
  end
  discriminator = '0;
endfunction

function automatic void start_forced(longint x);
  for (int index = forced.size() - 1; index >= 0; index--) begin
    if (forced[index].crossing == x) begin
      if (!can_start(forced[index].row, forced[index].col)) begin
        $fatal(1, "directed pulse on a busy pixel");
      end
      start_pulse(forced[index].row, forced[index].col, forced[index].length);
      forced.delete(index);
    end
  end
endfunction

// BROADCAST TIMING
// Strobe, expiry and trigger of the word driven before edge `next`, which the
// regions act on LATENCY edges later. Returns 1 when a trigger left.
function automatic bit crossing_fields(inout bcast_t word, input longint next,
                                       output trigger_t sent);
  longint arrival;

  sent = '{crossing: 0, stamp: '0, tag: 0};
  word.flush = flush_request;
  if (flush_request) begin
    flush_edge = next + LATENCY;
    flush_request = 1'b0;
    flushes++;
  end
  // The regions sample the discriminators two clocks before the strobe of
  // the same crossing, so crossing 1 is the first with both.
  arrival = next + LATENCY - ORIGIN;
  if (arrival >= longint'(PHASES - SAMPLE_LEAD) && (arrival + SAMPLE_LEAD) % PHASES == 0) begin
    word.sample_strobe = 1'b1;
  end
  if (next + LATENCY < ORIGIN + PHASES) begin
    return 1'b0;
  end
  if (arrival % PHASES == 0) begin
    word.bx_strobe = 1'b1;
    word.bx_stamp  = STAMP_W'(arrival / PHASES);
  end
  if (arrival % PHASES == 4) begin
    word.expire_valid = 1'b1;
    word.expire_stamp = STAMP_W'(arrival / PHASES - EXPIRY);
  end
  if (trigger_queue.size() != 0 && trigger_queue[0].crossing < arrival / PHASES) begin
    $fatal(1, "trigger for crossing %0d was not sent in time", trigger_queue[0].crossing);
  end
  if (arrival % PHASES == 2 && trigger_queue.size() != 0 &&
      trigger_queue[0].crossing == arrival / PHASES) begin
    sent = trigger_queue.pop_front();
    word.trig_valid = 1'b1;
    word.trig_stamp = sent.stamp;
    word.trig_tag = TAG_W'(sent.tag);
    return 1'b1;
  end
  return 1'b0;
endfunction

function automatic void add_command(inout bcast_t word, input longint next);
  if (commands.size() != 0 && commands[0].edge_index == next) begin
    word.pixcfg = commands[0].request;
    void'(commands.pop_front());
  end
endfunction

function automatic longint crossing_now();
  return (clock_count - ORIGIN) / PHASES;
endfunction

task automatic wait_crossings(int unsigned count);
  repeat (count * PHASES) @(negedge clk);
endtask

// PIXEL CONFIGURATION MODEL
response_t   responses              [$];
int unsigned reads_checked = 0;
int unsigned reads_unanswerable = 0;

// Queue one request for the given edge and apply it to the model at once.
task automatic pixcfg(longint at, pixcfg_op_e op, int unsigned row, int unsigned column,
                      logic [MAX_CORE_COLS-1:0] columns, logic [CORE_SIZE-1:0] mask,
                      logic [PIXEL_CFG_W-1:0] fields, pixel_cfg_t data);
  pixcfg_req_t request;
  bit          in_core;

  request = '0;
  request.op = op;
  request.row = PIX_ROW_W'(row);
  request.read_column = PIX_COL_W'(column);
  request.column_mask = columns;
  request.pixel_mask = mask;
  request.field_mask = fields;
  request.data = data;
  commands.push_back('{edge_index: at, request: request});

  in_core = row >= ROW_BASE && row < ROW_BASE + PIXEL_ROWS;
  if (op == PIXCFG_WRITE && in_core) begin
    for (int col = 0; col < PIXEL_COLS; col++) begin
      if (columns[col/CORE_SIZE] && mask[col%CORE_SIZE]) begin
        cfg[row-ROW_BASE][col] = (cfg[row-ROW_BASE][col] & ~fields) | (data & fields);
      end
    end
  end
  if (op == PIXCFG_READ) begin
    if (in_core && column < PIXEL_COLS) begin
      responses.push_back('{issued: at, data: cfg[row-ROW_BASE][column]});
    end else begin
      reads_unanswerable++;
    end
  end
endtask

always @(posedge clk) begin
  if (rst_n) begin
    if (pixcfg_rsp.valid) begin
      if (responses.size() == 0) begin
        fail($sformatf("unexpected configuration response %p", pixcfg_rsp));
      end else begin
        check(pixcfg_rsp.data == responses[0].data, $sformatf(
              "configuration read %h, expected %h", pixcfg_rsp.data, responses[0].data));
        check(clock_count - responses[0].issued <= RESPONSE_LIMIT, $sformatf(
              "configuration read took %0d clocks", clock_count - responses[0].issued));
        void'(responses.pop_front());
        reads_checked++;
      end
    end else begin
      check(pixcfg_rsp == '0, "response data without valid");
    end
    if (responses.size() != 0 && clock_count - responses[0].issued > RESPONSE_LIMIT) begin
      fail("configuration read never answered");
      void'(responses.pop_front());
    end
  end
end

function automatic pixel_analog_t analog_of(pixel_cfg_t value);
  return
  '{
      inject_en: value.inject_en,
      feedback_trim: value.feedback_trim,
      threshold_trim: value.threshold_trim
  }
  ;
endfunction

task automatic check_analog();
  for (int row = 0; row < PIXEL_ROWS; row++) begin
    for (int col = 0; col < PIXEL_COLS; col++) begin
      pixel_analog_t want;
      want = analog_of(cfg[row][col]);
      check(pixel_analog[row][col] == want, $sformatf(
            "pixel (%0d, %0d) drives %p, expected %p",
            row + ROW_BASE,
            col,
            pixel_analog[row][col],
            want
            ));
    end
  end
endtask

task automatic wait_commands();
  while (commands.size() != 0) @(negedge clk);
  repeat (RESPONSE_LIMIT + 4) @(negedge clk);
endtask

// UPSETS
int unsigned upsets = 0;
int unsigned corrections = 0;

always @(posedge clk) begin
  if (rst_n) begin
    corrections += seu;
  end
end
