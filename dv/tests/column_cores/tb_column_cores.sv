// Full core column with its regions against a model of hits, readout order, loss, hit-OR and pixel configuration.
`timescale 1ns / 1ps

module tb_column_cores;
  import omr_pkg::*;

  parameter int unsigned CORE_ROWS = 3;
  parameter int unsigned SPAN = 2;
  parameter int unsigned NUM_TAGS = 8;
  parameter int unsigned BUFFER_DEPTH = 4;
  parameter int unsigned CROSSINGS = 1200;  // per random phase

  localparam int unsigned ROW_HOPS = (CORE_ROWS + SPAN - 1) / SPAN;
  localparam int unsigned LATENCY = ROW_HOPS + 1;  // column foot to the regions, in clocks
  localparam int unsigned PIXEL_ROWS = CORE_ROWS * CORE_SIZE;
  localparam int unsigned REGIONS = REGIONS_PER_CORE;
  localparam int unsigned PIXELS = PIXELS_PER_REGION;
  localparam int unsigned EXPIRY = 24;  // crossings from a hit to its expiry
  localparam int unsigned HISTORY = 64;  // crossings kept by the model
  localparam longint ORIGIN = 40;  // clock edge that samples crossing 0
  localparam longint RESPONSE_LIMIT = 64;
  localparam int unsigned WATCHDOG = 150_000;
  localparam int unsigned RESET_CLOCKS = 10;

  typedef logic [PIXELS-1:0][TOT_W-1:0] tot_t;

  typedef struct {
    longint      edge_index;
    pixcfg_req_t request;
  } command_t;

  typedef struct {
    longint     issued;
    pixel_cfg_t data;
  } response_t;

  // CLOCK AND RESET
  // Blocks on the rising edge see clock_count as the index of that edge, and
  // blocks on the falling edge see the index of the next one.
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint clock_count = 0;

  always #5 clk = ~clk;

  // Flops start at random values and the reset stages only clear on a clock
  // edge, so assertions stay off until reset has reached every level.
  initial begin
    #1 $assertoff;
    repeat (RESET_CLOCKS) @(posedge clk);
    $asserton;
  end

  always @(posedge clk) begin
    clock_count <= clock_count + 1;
  end

  // DESIGN UNDER TEST
  bcast_t                                           bcast;
  logic          [   PIXEL_ROWS-1:0][CORE_SIZE-1:0] discriminator;
  pixel_analog_t [   PIXEL_ROWS-1:0][CORE_SIZE-1:0] pixel_analog;
  logic          [HIT_OR_GROUPS-1:0]                hit_or;
  logic                                             col_valid;
  col_word_t                                        col_word;
  logic                                             col_ready;
  logic          [       LOSS_W-1:0]                col_lost;
  pixcfg_rsp_t                                      pixcfg_rsp;
  logic                                             seu;

  omr_column #(
      .CORE_ROWS   (CORE_ROWS),
      .BUFFER_DEPTH(BUFFER_DEPTH),
      .NUM_TAGS    (NUM_TAGS),
      .SPAN        (SPAN)
  ) u_column (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .bcast_i        (bcast),
      .discriminator_i(discriminator),
      .pixel_analog_o (pixel_analog),
      .hit_or_o       (hit_or),
      .col_valid_o    (col_valid),
      .col_word_o     (col_word),
      .col_ready_i    (col_ready),
      .col_lost_o     (col_lost),
      .pixcfg_rsp_o   (pixcfg_rsp),
      .seu_o          (seu)
  );

  // CHECK BOOKKEEPING
  int unsigned checks = 0;
  int unsigned errors = 0;

  function automatic void fail(string message);
    errors++;
    $display("FAIL at clock %0d: %s", clock_count, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endfunction

  // MODEL STATE
  pixel_cfg_t cfg[PIXEL_ROWS][CORE_SIZE];
  int unsigned remaining[PIXEL_ROWS][CORE_SIZE];  // samples still high after this one
  bit sample_now[PIXEL_ROWS][CORE_SIZE];
  bit sample_before[PIXEL_ROWS][CORE_SIZE];
  logic [TOT_W-1:0] pending_code[PIXEL_ROWS][CORE_SIZE];  // code of the pulse being started

  logic [PIXELS-1:0] hit_map[HISTORY][CORE_ROWS][REGIONS];
  tot_t hit_tot[HISTORY][CORE_ROWS][REGIONS];
  bit triggered[HISTORY];
  logic [HIT_OR_GROUPS-1:0] hit_or_expected[HISTORY];
  int occupancy[CORE_ROWS][REGIONS];

  col_word_t expected[$];
  int unsigned free_tags[$];
  int unsigned broadcast_order[$];
  int unsigned lost_expected = 0;
  int unsigned lost_seen = 0;
  longint planned_crossing = 0;
  longint first_crossing = 1;  // earliest crossing a trigger may name

  // Pulses requested by directed cases: crossing, pixel and length.
  typedef struct {
    longint      crossing;
    int unsigned row;
    int unsigned col;
    int unsigned length;
  } pulse_t;

  pulse_t                  forced                                                           [$];

  // Traffic knobs
  int unsigned             density = 0;  // percent of regions with a new pulse per crossing
  int unsigned             trigger_percent = 0;
  int unsigned             ready_percent = 100;
  bit                      random_pulses = 1'b0;
  bit                      expiry_on = 1'b1;
  logic        [TOT_W-1:0] tot_limit = '0;

  function automatic logic [TOT_W-1:0] code_of(int unsigned length);
    int unsigned limit;
    limit = (tot_limit == '0) ? 15 : tot_limit;
    return (length < limit) ? TOT_W'(length) : TOT_OVERFLOW;
  endfunction

  function automatic int unsigned region_of(int unsigned row, int unsigned col);
    return 4 * ((row % CORE_SIZE) / 2) + col / 2;
  endfunction

  function automatic int unsigned pixel_of(int unsigned row, int unsigned col);
    return 2 * (row % 2) + (col % 2);
  endfunction

  function automatic bit can_start(int unsigned row, int unsigned col);
    return remaining[row][col] == 0 && !sample_now[row][col];
  endfunction

  function automatic void start_pulse(int unsigned row, int unsigned col, int unsigned length);
    // The pulse is high from the planned crossing on, for length samples.
    remaining[row][col] = length;
    pending_code[row][col] = code_of(length);
  endfunction

  // TRIGGERS
  typedef struct {
    longint             crossing;  // region crossing in which the broadcast arrives
    logic [STAMP_W-1:0] stamp;
    int unsigned        tag;
  } trigger_t;

  trigger_t trigger_queue[$];

  function automatic void issue_trigger(longint at, longint target, int unsigned tag);
    int unsigned slot;
    slot = target % HISTORY;
    triggered[slot] = 1'b1;
    for (int row = 0; row < CORE_ROWS; row++) begin
      for (int region = 0; region < REGIONS; region++) begin
        if (hit_map[slot][row][region] != '0) begin
          col_word_t word;
          word = '0;
          word.tag = TAG_W'(tag);
          word.core_row = ROW_W'(row);
          word.region = REGION_W'(region);
          word.hit_map = hit_map[slot][row][region];
          word.tot = hit_tot[slot][row][region];
          expected.push_back(word);
        end
      end
    end
    expected.push_back('{token: 1'b1, tag: TAG_W'(tag), default: '0});
    broadcast_order.push_back(tag);
    trigger_queue.push_back('{crossing: at, stamp: STAMP_W'(target), tag: tag});
  endfunction

  // CROSSING PLAN
  // Called while the previous crossing is being sampled, so that the
  // discriminator changes early in the crossing.
  function automatic void plan_crossing(longint x);
    int unsigned slot;
    longint      gone;

    slot = x % HISTORY;
    triggered[slot] = 1'b0;
    for (int row = 0; row < CORE_ROWS; row++) begin
      for (int region = 0; region < REGIONS; region++) begin
        hit_map[slot][row][region] = '0;
        hit_tot[slot][row][region] = '0;
      end
    end

    // Entries of an untriggered crossing leave by expiry. The model frees
    // them one crossing late, which only makes it more careful.
    gone = x - EXPIRY - 1;
    if (gone > 0 && !triggered[gone%HISTORY]) begin
      for (int row = 0; row < CORE_ROWS; row++) begin
        for (int region = 0; region < REGIONS; region++) begin
          if (hit_map[gone%HISTORY][row][region] != '0) begin
            occupancy[row][region]--;
          end
        end
      end
    end

    for (int row = 0; row < PIXEL_ROWS; row++) begin
      for (int col = 0; col < CORE_SIZE; col++) begin
        sample_before[row][col] = sample_now[row][col];
      end
    end

    // Directed pulses
    for (int index = forced.size() - 1; index >= 0; index--) begin
      if (forced[index].crossing == x) begin
        if (!can_start(forced[index].row, forced[index].col)) begin
          $fatal(1, "directed pulse on a busy pixel");
        end
        start_pulse(forced[index].row, forced[index].col, forced[index].length);
        forced.delete(index);
      end
    end

    // Random pulses, only where the region keeps two free entries
    if (random_pulses) begin
      for (int row = 0; row < CORE_ROWS; row++) begin
        for (int region = 0; region < REGIONS; region++) begin
          if ($urandom_range(
                  0, 99
              ) < density && occupancy[row][region] <= int'(BUFFER_DEPTH) - 2) begin
            for (int pixel = 0; pixel < PIXELS; pixel++) begin
              int unsigned prow;
              int unsigned pcol;
              prow = CORE_SIZE * row + 2 * (region / 4) + pixel / 2;
              pcol = 2 * (region % 4) + pixel % 2;
              if ($urandom_range(0, 1) && can_start(prow, pcol)) begin
                start_pulse(prow, pcol, ($urandom_range(0, 9) == 0) ? $urandom_range(13, 18
                            ) : $urandom_range(1, 8));
              end
            end
          end
        end
      end
    end

    // Samples, leading edges and entries
    for (int row = 0; row < PIXEL_ROWS; row++) begin
      for (int col = 0; col < CORE_SIZE; col++) begin
        bit starting;
        starting = remaining[row][col] != 0 && !sample_before[row][col];
        sample_now[row][col] = remaining[row][col] != 0;
        if (remaining[row][col] != 0) begin
          remaining[row][col]--;
        end
        if (starting && cfg[row][col].enable) begin
          int unsigned core;
          int unsigned region;
          int unsigned pixel;
          core = row / CORE_SIZE;
          region = region_of(row, col);
          pixel = pixel_of(row, col);
          hit_map[slot][core][region][pixel] = 1'b1;
          hit_tot[slot][core][region][pixel] = pending_code[row][col];
        end
      end
    end

    for (int row = 0; row < CORE_ROWS; row++) begin
      for (int region = 0; region < REGIONS; region++) begin
        if (hit_map[slot][row][region] != '0) begin
          if (occupancy[row][region] >= int'(BUFFER_DEPTH)) begin
            lost_expected += $countones(hit_map[slot][row][region]);
            hit_map[slot][row][region] = '0;
            hit_tot[slot][row][region] = '0;
          end else begin
            occupancy[row][region]++;
          end
        end
      end
    end

    hit_or_expected[slot] = '0;
    for (int row = 0; row < PIXEL_ROWS; row++) begin
      for (int col = 0; col < CORE_SIZE; col++) begin
        if (sample_now[row][col] && cfg[row][col].hit_or_en) begin
          hit_or_expected[slot][pixel_of(row, col)] = 1'b1;
        end
      end
    end

    // One trigger per crossing, for a crossing that has not expired
    if ($urandom_range(0, 99) < trigger_percent && free_tags.size() != 0) begin
      longint target;
      target = x - $urandom_range(1, EXPIRY - 4);
      if (target > 0 && target >= first_crossing && !triggered[target%HISTORY]) begin
        issue_trigger(x + 1, target, free_tags.pop_front());
      end
    end
    planned_crossing = x;
  endfunction

  // STIMULUS DRIVER
  command_t commands[$];

  always @(negedge clk) begin
    longint next;
    longint arrival;

    next = clock_count;
    bcast = '0;
    bcast.tot_limit = tot_limit;
    col_ready = ($urandom_range(0, 99) < ready_percent);

    if (next + LATENCY >= ORIGIN + PHASES) begin
      arrival = next + LATENCY - ORIGIN;
      if (arrival % PHASES == 0) begin
        bcast.bx_strobe = 1'b1;
        bcast.bx_stamp  = STAMP_W'(arrival / PHASES);
      end
      if (arrival % PHASES == 4 && expiry_on) begin
        bcast.expire_valid = 1'b1;
        bcast.expire_stamp = STAMP_W'(arrival / PHASES - EXPIRY);
      end
      if (trigger_queue.size() != 0 && trigger_queue[0].crossing < arrival / PHASES) begin
        $fatal(1, "trigger for crossing %0d was not sent in time", trigger_queue[0].crossing);
      end
      if (arrival % PHASES == 2 && trigger_queue.size() != 0 &&
          trigger_queue[0].crossing == arrival / PHASES) begin
        bcast.trig_valid = 1'b1;
        bcast.trig_stamp = trigger_queue[0].stamp;
        bcast.trig_tag   = TAG_W'(trigger_queue[0].tag);
        void'(trigger_queue.pop_front());
      end
    end

    if (next >= ORIGIN && (next - ORIGIN) % PHASES == 2) begin
      longint x;
      x = (next - ORIGIN) / PHASES + 1;
      plan_crossing(x);
      for (int row = 0; row < PIXEL_ROWS; row++) begin
        for (int col = 0; col < CORE_SIZE; col++) begin
          discriminator[row][col] = sample_now[row][col];
        end
      end
    end

    if (commands.size() != 0 && commands[0].edge_index == next) begin
      bcast.pixcfg = commands[0].request;
      void'(commands.pop_front());
    end
  end

  // PIXEL CONFIGURATION MODEL
  response_t responses[$];
  int unsigned reads_checked = 0;

  // Queue one request for the given edge and apply it to the model.
  task automatic pixcfg(longint at, pixcfg_op_e op, int unsigned row, int unsigned column,
                        logic [CORE_SIZE-1:0] mask, logic [PIXEL_CFG_W-1:0] fields,
                        pixel_cfg_t data);
    pixcfg_req_t request;
    request = '0;
    request.op = op;
    request.row = PIX_ROW_W'(row);
    request.read_column = PIX_COL_W'(column);
    request.pixel_mask = mask;
    request.field_mask = fields;
    request.data = data;
    commands.push_back('{edge_index: at, request: request});
    if (op == PIXCFG_WRITE && row < PIXEL_ROWS) begin
      for (int col = 0; col < CORE_SIZE; col++) begin
        if (mask[col]) begin
          cfg[row][col] = (cfg[row][col] & ~fields) | (data & fields);
        end
      end
    end
    if (op == PIXCFG_READ && row < PIXEL_ROWS) begin
      responses.push_back('{issued: at, data: cfg[row][column]});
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
      end
      if (responses.size() != 0 && clock_count - responses[0].issued > RESPONSE_LIMIT) begin
        fail("configuration read never answered");
        void'(responses.pop_front());
      end
    end
  end

  task automatic check_analog();
    for (int row = 0; row < PIXEL_ROWS; row++) begin
      for (int col = 0; col < CORE_SIZE; col++) begin
        pixel_analog_t want;
        want.inject_en = cfg[row][col].inject_en;
        want.feedback_trim = cfg[row][col].feedback_trim;
        want.threshold_trim = cfg[row][col].threshold_trim;
        check(pixel_analog[row][col] == want, $sformatf(
              "pixel (%0d, %0d) drives %p, expected %p", row, col, pixel_analog[row][col], want));
      end
    end
  endtask

  // COLUMN OUTPUT
  int unsigned words_seen = 0;
  int unsigned tokens_seen = 0;
  longint      record_seen_at  [CORE_ROWS][REGIONS];

  always @(posedge clk) begin
    if (rst_n) begin
      lost_seen += col_lost;
      if (col_valid && col_ready) begin
        words_seen++;
        if (expected.size() == 0) begin
          fail($sformatf("unexpected column word %p", col_word));
        end else begin
          check(col_word == expected[0], $sformatf(
                "column word %p, expected %p", col_word, expected[0]));
          void'(expected.pop_front());
        end
        if (col_word.token) begin
          tokens_seen++;
          free_tags.push_back(col_word.tag);
        end else if (col_word.core_row < CORE_ROWS) begin
          occupancy[col_word.core_row][col_word.region]--;
          record_seen_at[col_word.core_row][col_word.region] = clock_count;
        end
      end
    end
  end

  // HIT-OR
  // Just before the edge that samples crossing x+1 the column shows crossing x.
  int unsigned hit_or_checked = 0;

  always @(posedge clk) begin
    if (rst_n && clock_count >= ORIGIN + 2 * PHASES && (clock_count - ORIGIN) % PHASES == 0) begin
      longint x;
      x = (clock_count - ORIGIN) / PHASES - 1;
      if (x >= 1 && x <= planned_crossing) begin
        check(hit_or == hit_or_expected[x%HISTORY], $sformatf(
              "column hit-OR %b in crossing %0d, expected %b", hit_or, x, hit_or_expected[x%HISTORY]
              ));
        hit_or_checked++;
      end
    end
  end

  // SERVICE ORDER AND TOKEN DELAY
  int unsigned absorbed    [CORE_ROWS] [$];
  longint      head_push_at[ MAX_TAGS];

  for (genvar row = 0; row < CORE_ROWS; row++) begin : g_probe
    always @(posedge clk) begin
      if (rst_n && u_column.g_core[row].u_core.u_readout.token_take_o) begin
        absorbed[row].push_back(u_column.g_core[row].u_core.u_readout.token_tag_i);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_column.u_head.trig_valid_q) begin
        head_push_at[u_column.u_head.trig_tag_q] = clock_count;
      end
      if (u_column.u_head.token_valid_o) begin
        check(clock_count - head_push_at[u_column.u_head.token_word_o.tag] >= longint'(TOKEN_DELAY),
              $sformatf(
              "token %0d offered %0d clocks after its broadcast reached the head",
              u_column.u_head.token_word_o.tag,
              clock_count - head_push_at[u_column.u_head.token_word_o.tag]
              ));
      end
    end
  end

  task automatic check_service();
    for (int row = 0; row < CORE_ROWS; row++) begin
      check(absorbed[row].size() == broadcast_order.size(), $sformatf(
            "core %0d took %0d tokens for %0d broadcasts",
            row,
            absorbed[row].size(),
            broadcast_order.size()
            ));
      foreach (absorbed[row][index]) begin
        if (index < broadcast_order.size()) begin
          check(absorbed[row][index] == broadcast_order[index], $sformatf(
                "core %0d took token %0d as number %0d, expected %0d",
                row,
                absorbed[row][index],
                index,
                broadcast_order[index]
                ));
        end
      end
    end
  endtask

  // UPSETS
  int unsigned upsets = 0;
  int unsigned corrections = 0;

  localparam int unsigned HEAD_INDEX_W = $clog2(NUM_TAGS);
  localparam int unsigned HEAD_LINE = TOKEN_DELAY - 1;
  localparam int unsigned HEAD_READ = HEAD_LINE;  // read index bit 0
  localparam int unsigned HEAD_MATURE = HEAD_LINE + HEAD_INDEX_W + 1;
  localparam int unsigned HEAD_WRITE_LAP = HEAD_LINE + 3 * (HEAD_INDEX_W + 1) - 1;
  localparam int unsigned CORE_DONE = 0;
  localparam int unsigned CORE_TAG = REGIONS;
  localparam int unsigned CORE_HOLD = REGIONS + TAG_W;

  always @(posedge clk) begin
    if (rst_n) begin
      corrections += seu;
    end
  end

  task automatic upset_head(int unsigned position);
    @(negedge clk);
    u_column.u_head.u_state.u_copy_a.value_q[position] =
        !u_column.u_head.u_state.u_copy_a.value_q[position];
    upsets++;
  endtask

  task automatic upset_core(int unsigned row, int unsigned position);
    @(negedge clk);
    case (row)
      0:
      u_column.g_core[0].u_core.u_readout.u_state.u_copy_b.value_q[position] =
          !u_column.g_core[0].u_core.u_readout.u_state.u_copy_b.value_q[position];
      1:
      u_column.g_core[1].u_core.u_readout.u_state.u_copy_c.value_q[position] =
          !u_column.g_core[1].u_core.u_readout.u_state.u_copy_c.value_q[position];
      default:
      u_column.g_core[CORE_ROWS-1].u_core.u_readout.u_state.u_copy_a.value_q[position] =
          !u_column.g_core[CORE_ROWS-1].u_core.u_readout.u_state.u_copy_a.value_q[position];
    endcase
    upsets++;
  endtask

  // SEQUENCING
  function automatic longint crossing_now();
    return (clock_count - ORIGIN) / PHASES;
  endfunction

  task automatic wait_crossings(int unsigned count);
    repeat (count * PHASES) @(negedge clk);
  endtask

  task automatic drain(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while ((expected.size() != 0 || trigger_queue.size() != 0) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(expected.size() == 0, $sformatf("%0d column words never came out", expected.size()));
  endtask

  task automatic random_phase(int unsigned crossings, int unsigned hit_density,
                              int unsigned trigger_rate, int unsigned ready);
    density = hit_density;
    trigger_percent = trigger_rate;
    ready_percent = ready;
    random_pulses = 1'b1;
    wait_crossings(crossings);
    random_pulses   = 1'b0;
    trigger_percent = 0;
    wait_crossings(EXPIRY + 20);
    ready_percent = 100;
    drain(20_000);
  endtask

  initial begin
    longint      at;
    longint      x;
    int unsigned lost_before;
    pixel_cfg_t  data;

    for (int row = 0; row < PIXEL_ROWS; row++) begin
      for (int col = 0; col < CORE_SIZE; col++) begin
        cfg[row][col] = '{enable: 1'b1, default: '0};
        remaining[row][col] = 0;
        sample_now[row][col] = 1'b0;
        discriminator[row][col] = 1'b0;
      end
    end
    for (int row = 0; row < CORE_ROWS; row++) begin
      for (int region = 0; region < REGIONS; region++) begin
        occupancy[row][region] = 0;
      end
    end
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      free_tags.push_back(tag);
    end
    bcast = '0;
    col_ready = 1'b1;

    repeat (RESET_CLOCKS + 2) @(negedge clk);
    rst_n = 1'b1;
    repeat (ORIGIN) @(negedge clk);

    // Reset configuration: every pixel enabled, nothing else set
    check_analog();
    at = clock_count + 2;
    for (int index = 0; index < 6; index++) begin
      int unsigned row;
      row = $urandom_range(0, PIXEL_ROWS - 1);
      pixcfg(at + (RESPONSE_LIMIT + 2) * index, PIXCFG_READ, row, $urandom_range(0, CORE_SIZE - 1),
             '0, '0, '0);
    end
    while (commands.size() != 0) @(negedge clk);
    repeat (RESPONSE_LIMIT + 4) @(negedge clk);

    // Configuration writes across rows, some followed by a read on the next
    // clock. Reads stay a response time apart, as the register file sends them.
    at = clock_count + 2;
    for (int index = 0; index < 60; index++) begin
      int unsigned row;
      row = $urandom_range(0, PIXEL_ROWS - 1);
      pixcfg(at, PIXCFG_WRITE, row, 0, CORE_SIZE'($urandom), PIXEL_CFG_W'($urandom),
             pixel_cfg_t'($urandom));
      at += 1;
      if (index % 3 == 0) begin
        pixcfg(at, PIXCFG_READ, row, $urandom_range(0, CORE_SIZE - 1), '0, '0, '0);
        at += RESPONSE_LIMIT + 2;
      end else begin
        at += $urandom_range(0, 2);
      end
    end
    while (commands.size() != 0) @(negedge clk);
    repeat (RESPONSE_LIMIT + 4) @(negedge clk);
    check_analog();

    // Traffic configuration: most pixels enabled, a few disabled, hit-OR on a sample
    at = clock_count + 2;
    for (int row = 0; row < PIXEL_ROWS; row++) begin
      data = '0;
      data.enable = 1'b1;
      pixcfg(at, PIXCFG_WRITE, row, 0, '1, '1, data);
      at++;
      data.enable = 1'b0;
      pixcfg(at, PIXCFG_WRITE, row, 0,
             CORE_SIZE'($urandom) & CORE_SIZE'($urandom) & CORE_SIZE'($urandom),
             PIXEL_CFG_W'(1) << 9, data);
      at++;
      data.hit_or_en = 1'b1;
      pixcfg(at, PIXCFG_WRITE, row, 0, CORE_SIZE'($urandom) & CORE_SIZE'($urandom),
             PIXEL_CFG_W'(1) << 11, data);
      at++;
    end
    while (commands.size() != 0) @(negedge clk);
    repeat (2 * LATENCY + 4) @(negedge clk);
    check_analog();
    first_crossing  = crossing_now() + 2;

    // Tokens back to back: a trigger in every crossing and no hits
    trigger_percent = 100;
    wait_crossings(4 * NUM_TAGS);
    trigger_percent = 0;
    drain(4000);

    // Tags piled up behind a stalled column
    ready_percent = 0;
    trigger_percent = 100;
    density = 3;
    random_pulses = 1'b1;
    wait_crossings(3 * NUM_TAGS);
    random_pulses   = 1'b0;
    trigger_percent = 0;
    wait_crossings(4);
    ready_percent = 100;
    drain(8000);

    // Random traffic with back-pressure and upsets
    fork
      random_phase(CROSSINGS, 4, 40, 70);
      begin
        wait_crossings(100);
        upset_head(HEAD_READ);
        wait_crossings(50);
        upset_core(0, CORE_HOLD);
        wait_crossings(50);
        upset_head(HEAD_MATURE);
        wait_crossings(50);
        upset_core(1, CORE_TAG + 1);
        wait_crossings(50);
        upset_head(HEAD_WRITE_LAP);
        wait_crossings(50);
        upset_core(2, CORE_DONE + 3);
      end
    join
    check(lost_seen == 0, $sformatf("%0d hits lost in traffic that never fills a region", lost_seen
          ));

    // Every pixel enabled for the directed cases
    at = clock_count + 2;
    data = '0;
    data.enable = 1'b1;
    for (int row = 0; row < PIXEL_ROWS; row++) begin
      pixcfg(at + row, PIXCFG_WRITE, row, 0, '1, PIXEL_CFG_W'(1) << 9, data);
    end
    while (commands.size() != 0) @(negedge clk);
    repeat (2 * LATENCY + 4) @(negedge clk);
    check_analog();

    // Region order at short latency: a long pulse in region 2 and a short one
    // in region 9 of the same core, triggered one crossing later.
    x = planned_crossing + 3;
    forced.push_back('{crossing: x, row: CORE_SIZE * 1 + 0, col: 4, length: 14});  // region 2
    forced.push_back('{crossing: x, row: CORE_SIZE * 1 + 5, col: 3, length: 1});  // region 9
    forced.push_back('{crossing: x, row: CORE_SIZE * (CORE_ROWS - 1) + 0, col: 0, length: 2});
    while (planned_crossing < x + 1) @(negedge clk);
    issue_trigger(x + 2, x, free_tags.pop_front());
    drain(4000);
    check(record_seen_at[1][2] >= ORIGIN + PHASES * (x + 14), $sformatf(
          "region 2 left at clock %0d, before its pulse ended", record_seen_at[1][2]));
    check(record_seen_at[1][9] > record_seen_at[1][2], "region 9 left before region 2");

    // Buffer overflow in three cores at once: every crossing brings a leading
    // edge for twelve crossings, so the last four find the buffer full.
    wait_crossings(EXPIRY + 4);
    lost_before = lost_expected;
    x = planned_crossing + 3;
    for (int step = 0; step < BUFFER_DEPTH + 4; step++) begin
      for (int core = 0; core < CORE_ROWS; core += 2) begin
        if (step % 2 == 0) begin
          forced.push_back('{crossing: x + step, row: CORE_SIZE * core + 2, col: 2, length: 1});
        end else begin
          forced.push_back('{crossing: x + step, row: CORE_SIZE * core + 3, col: 2, length: 1});
          forced.push_back('{crossing: x + step, row: CORE_SIZE * core + 3, col: 3, length: 1});
        end
      end
    end
    while (planned_crossing < x + BUFFER_DEPTH + 6) @(negedge clk);
    wait_crossings(EXPIRY + 4);
    check(lost_expected > lost_before, "the overflow case lost nothing in the model");
    check(lost_seen == lost_expected, $sformatf(
          "%0d lost hits counted, expected %0d", lost_seen, lost_expected));

    // Traffic again after the overflow, with heavier back-pressure
    random_phase(CROSSINGS / 2, 6, 50, 40);
    check_service();
    check(lost_seen == lost_expected, $sformatf(
          "%0d lost hits counted, expected %0d", lost_seen, lost_expected));
    check(corrections == upsets, $sformatf(
          "%0d corrections reported for %0d upsets", corrections, upsets));
    check(responses.size() == 0, "configuration reads left unanswered");

    $display("column_cores: %0d words, %0d tokens, %0d reads, %0d hit-OR crossings, %0d lost",
             words_seen, tokens_seen, reads_checked, hit_or_checked, lost_seen);
    if (checks == 0 || tokens_seen == 0 || words_seen == tokens_seen || reads_checked == 0 ||
        hit_or_checked == 0) begin
      fail("nothing was checked");
    end
    if (errors == 0) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $display("TEST FAILED: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d clocks", WATCHDOG);
  end

endmodule
