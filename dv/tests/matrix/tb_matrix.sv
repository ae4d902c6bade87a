// Pixel matrix at 64 x 64 against a model of the broadcast timing, configuration, hit-OR, loss and readout.
`timescale 1ns / 1ps

module tb_matrix;
  import omr_pkg::*;

  parameter int unsigned CORE_ROWS = 8;
  parameter int unsigned CORE_COLS = 8;
  parameter int unsigned BUFFER_DEPTH = 4;
  parameter int unsigned MODEL_DEPTH = BUFFER_DEPTH;  // 0 with the region double
  parameter int unsigned NUM_TAGS = 8;
  parameter int unsigned CROSSINGS = 400;  // random readout traffic
  parameter int unsigned READOUT_DENSITY = 3;  // per mille of regions with a pulse per crossing

  localparam int unsigned PIXEL_ROWS = CORE_ROWS * CORE_SIZE;
  localparam int unsigned PIXEL_COLS = CORE_COLS * CORE_SIZE;
  localparam int unsigned REGIONS = REGIONS_PER_CORE;
  localparam int unsigned PIXELS = PIXELS_PER_REGION;
  localparam int unsigned EXPIRY = 24;  // crossings from a hit to its expiry
  localparam int unsigned HISTORY = 64;  // crossings kept by the model
  localparam longint ORIGIN = 64;  // clock edge that samples crossing 0
  localparam longint RESPONSE_LIMIT = 64;
  localparam int unsigned WATCHDOG = 100_000;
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

  typedef struct {
    longint      crossing;
    int unsigned row;
    int unsigned col;
    int unsigned length;
  } pulse_t;

  typedef struct {
    longint             crossing;  // region crossing in which the broadcast arrives
    logic [STAMP_W-1:0] stamp;
    int unsigned        tag;
  } trigger_t;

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
  bcast_t                                            bcast;
  logic          [   PIXEL_ROWS-1:0][PIXEL_COLS-1:0] discriminator;
  pixel_analog_t [   PIXEL_ROWS-1:0][PIXEL_COLS-1:0] pixel_analog;
  logic          [HIT_OR_GROUPS-1:0]                 hit_or;
  logic          [    CORE_COLS-1:0]                 col_valid;
  col_word_t     [    CORE_COLS-1:0]                 col_word;
  logic          [    CORE_COLS-1:0]                 col_ready;
  logic          [    CORE_COLS-1:0][    LOSS_W-1:0] col_lost;
  pixcfg_rsp_t                                       pixcfg_rsp;
  logic                                              seu;

  omr_matrix #(
      .CORE_ROWS   (CORE_ROWS),
      .CORE_COLS   (CORE_COLS),
      .BUFFER_DEPTH(BUFFER_DEPTH),
      .NUM_TAGS    (NUM_TAGS)
  ) u_matrix (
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
    if (errors < 40) begin
      $display("FAIL at clock %0d: %s", clock_count, message);
    end
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endfunction

  // MODEL STATE
  pixel_cfg_t cfg[PIXEL_ROWS][PIXEL_COLS];
  int unsigned remaining[PIXEL_ROWS][PIXEL_COLS];  // samples still high
  bit sample_now[PIXEL_ROWS][PIXEL_COLS];
  logic [TOT_W-1:0] pending_code[PIXEL_ROWS][PIXEL_COLS];
  logic [PIXELS-1:0] hit_map[HISTORY][CORE_COLS][CORE_ROWS][REGIONS];
  tot_t hit_tot[HISTORY][CORE_COLS][CORE_ROWS][REGIONS];
  bit triggered[HISTORY];
  logic [HIT_OR_GROUPS-1:0] hit_or_expected[HISTORY];
  int occupancy[CORE_COLS][CORE_ROWS][REGIONS];

  col_word_t expected[CORE_COLS][$];
  int unsigned free_tags[$];
  int unsigned lost_expected[CORE_COLS];
  int unsigned lost_seen[CORE_COLS];
  longint planned_crossing = 0;
  longint first_crossing = 1;
  pulse_t forced[$];
  trigger_t trigger_queue[$];
  command_t commands[$];

  // Traffic knobs
  int unsigned density = 0;  // per mille of regions with a new pulse per crossing
  int unsigned trigger_percent = 0;
  int unsigned ready_percent = 100;
  int unsigned noise_percent = 0;  // discriminator noise for the hit-OR phase
  bit random_pulses = 1'b0;

  function automatic logic [TOT_W-1:0] code_of(int unsigned length);
    return (length < 15) ? TOT_W'(length) : TOT_OVERFLOW;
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

  function automatic void issue_trigger(longint at, longint target, int unsigned tag);
    int unsigned slot;
    slot = target % HISTORY;
    triggered[slot] = 1'b1;
    for (int column = 0; column < CORE_COLS; column++) begin
      for (int row = 0; row < CORE_ROWS; row++) begin
        for (int region = 0; region < REGIONS; region++) begin
          if (hit_map[slot][column][row][region] != '0) begin
            col_word_t word;
            word = '0;
            word.tag = TAG_W'(tag);
            word.core_row = ROW_W'(row);
            word.region = REGION_W'(region);
            word.hit_map = hit_map[slot][column][row][region];
            word.tot = hit_tot[slot][column][row][region];
            expected[column].push_back(word);
          end
        end
      end
      expected[column].push_back('{token: 1'b1, tag: TAG_W'(tag), default: '0});
    end
    trigger_queue.push_back('{crossing: at, stamp: STAMP_W'(target), tag: tag});
  endfunction

  // CROSSING PLAN
  function automatic void plan_crossing(longint x);
    int unsigned slot;
    longint      gone;
    bit          previous[PIXEL_ROWS][PIXEL_COLS];

    slot = x % HISTORY;
    triggered[slot] = 1'b0;
    gone = x - EXPIRY - 1;
    for (int column = 0; column < CORE_COLS; column++) begin
      for (int row = 0; row < CORE_ROWS; row++) begin
        for (int region = 0; region < REGIONS; region++) begin
          if (gone > 0 && !triggered[gone%HISTORY] &&
              hit_map[gone%HISTORY][column][row][region] != '0) begin
            occupancy[column][row][region]--;
          end
          hit_map[slot][column][row][region] = '0;
          hit_tot[slot][column][row][region] = '0;
        end
      end
    end

    previous = sample_now;
    for (int index = forced.size() - 1; index >= 0; index--) begin
      if (forced[index].crossing == x) begin
        if (!can_start(forced[index].row, forced[index].col)) begin
          $fatal(1, "directed pulse on a busy pixel");
        end
        start_pulse(forced[index].row, forced[index].col, forced[index].length);
        forced.delete(index);
      end
    end

    if (random_pulses) begin
      for (int column = 0; column < CORE_COLS; column++) begin
        for (int row = 0; row < CORE_ROWS; row++) begin
          for (int region = 0; region < REGIONS; region++) begin
            if ($urandom_range(
                    0, 999
                ) < density && (MODEL_DEPTH == 0 ||
                                occupancy[column][row][region] <= int'(MODEL_DEPTH) - 2)) begin
              for (int pixel = 0; pixel < PIXELS; pixel++) begin
                int unsigned prow;
                int unsigned pcol;
                prow = CORE_SIZE * row + 2 * (region / 4) + pixel / 2;
                pcol = CORE_SIZE * column + 2 * (region % 4) + pixel % 2;
                if ($urandom_range(0, 1) && can_start(prow, pcol)) begin
                  start_pulse(prow, pcol, $urandom_range(1, 16));
                end
              end
            end
          end
        end
      end
    end

    hit_or_expected[slot] = '0;
    for (int row = 0; row < PIXEL_ROWS; row++) begin
      for (int col = 0; col < PIXEL_COLS; col++) begin
        bit starting;
        starting = remaining[row][col] != 0 && !previous[row][col];
        sample_now[row][col] = remaining[row][col] != 0;
        if (remaining[row][col] != 0) begin
          remaining[row][col]--;
        end
        // Noise only on pixels the regions ignore
        if (!cfg[row][col].enable && remaining[row][col] == 0 && $urandom_range(
                0, 99
            ) < noise_percent) begin
          sample_now[row][col] = 1'b1;
        end
        if (starting && cfg[row][col].enable) begin
          int unsigned column;
          column = col / CORE_SIZE;
          hit_map[slot][column][row/CORE_SIZE][region_of(row, col)][pixel_of(row, col)] = 1'b1;
          hit_tot[slot][column][row/CORE_SIZE][region_of(row, col)][pixel_of(row, col)] =
              pending_code[row][col];
        end
        if (sample_now[row][col] && cfg[row][col].hit_or_en) begin
          hit_or_expected[slot][pixel_of(row, col)] = 1'b1;
        end
      end
    end

    for (int column = 0; column < CORE_COLS; column++) begin
      for (int row = 0; row < CORE_ROWS; row++) begin
        for (int region = 0; region < REGIONS; region++) begin
          if (hit_map[slot][column][row][region] != '0) begin
            if (occupancy[column][row][region] >= int'(MODEL_DEPTH)) begin
              lost_expected[column] += $countones(hit_map[slot][column][row][region]);
              hit_map[slot][column][row][region] = '0;
              hit_tot[slot][column][row][region] = '0;
            end else begin
              occupancy[column][row][region]++;
            end
          end
        end
      end
    end

    if ($urandom_range(0, 99) < trigger_percent && free_tags.size() != 0) begin
      longint target;
      target = x - $urandom_range(1, EXPIRY - 4);
      if (target >= first_crossing && !triggered[target%HISTORY]) begin
        issue_trigger(x + 1, target, free_tags.pop_front());
      end
    end
    planned_crossing = x;
  endfunction

  // STIMULUS DRIVER
  // Fields that the matrix ignores in a clock carry random values, so that
  // the latency check sees a new word on every clock.
  always @(negedge clk) begin
    longint next;
    longint arrival;

    next  = clock_count;
    // Like the periphery, the driver sends nothing until well after reset.
    bcast = '0;
    if (next >= ORIGIN - 2 * PHASES) begin
      bcast = bcast_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    end
    bcast.bx_strobe = 1'b0;
    bcast.expire_valid = 1'b0;
    bcast.trig_valid = 1'b0;
    bcast.tot_limit = '0;
    bcast.tw_enable = 1'b0;
    bcast.pixcfg.op = PIXCFG_NONE;
    for (int column = 0; column < CORE_COLS; column++) begin
      col_ready[column] = ($urandom_range(0, 99) < ready_percent);
    end

    if (next + BCAST_LATENCY >= ORIGIN + PHASES) begin
      arrival = next + BCAST_LATENCY - ORIGIN;
      if (arrival % PHASES == 0) begin
        bcast.bx_strobe = 1'b1;
        bcast.bx_stamp  = STAMP_W'(arrival / PHASES);
      end
      if (arrival % PHASES == 4) begin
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
      plan_crossing((next - ORIGIN) / PHASES + 1);
      for (int row = 0; row < PIXEL_ROWS; row++) begin
        for (int col = 0; col < PIXEL_COLS; col++) begin
          discriminator[row][col] = sample_now[row][col];
        end
      end
    end

    if (commands.size() != 0 && commands[0].edge_index == next) begin
      bcast.pixcfg = commands[0].request;
      void'(commands.pop_front());
    end
  end

  // BROADCAST LATENCY AT EVERY CORE AND COLUMN HEAD
  bcast_t      sent                [longint];
  int unsigned latency_checked = 0;

  function automatic bcast_t column_view(bcast_t word, int unsigned column);
    bcast_t view;
    view = word;
    if (word.pixcfg.op == PIXCFG_WRITE && !word.pixcfg.column_mask[column]) begin
      view.pixcfg.op = PIXCFG_NONE;
    end
    if (word.pixcfg.op == PIXCFG_READ && word.pixcfg.read_column / CORE_SIZE != column) begin
      view.pixcfg.op = PIXCFG_NONE;
    end
    view.pixcfg.column_mask = '0;
    view.pixcfg.read_column = word.pixcfg.read_column % CORE_SIZE;
    return view;
  endfunction

  always @(posedge clk) begin
    sent[clock_count] = bcast;
    if (sent.exists(clock_count - 2 * BCAST_LATENCY)) begin
      sent.delete(clock_count - 2 * BCAST_LATENCY);
    end
  end

  for (genvar column = 0; column < CORE_COLS; column++) begin : g_column_probe
    for (genvar row = 0; row < CORE_ROWS; row++) begin : g_core_probe
      always @(posedge clk) begin
        if (rst_n && clock_count > ORIGIN && sent.exists(clock_count - BCAST_LATENCY)) begin
          check(u_matrix.g_column[column].u_column.g_core[row].u_core.bcast_q == column_view(
                sent[clock_count-BCAST_LATENCY], column), $sformatf(
                "core (%0d, %0d) broadcast differs from bcast_i %0d clocks earlier",
                row,
                column,
                BCAST_LATENCY
                ));
          latency_checked++;
        end
      end
    end

    always @(posedge clk) begin
      if (rst_n && clock_count > ORIGIN && sent.exists(clock_count - BCAST_LATENCY)) begin
        check(
            u_matrix.g_column[column].u_column.u_head.trig_valid_q ==
              sent[clock_count-BCAST_LATENCY].trig_valid && (!sent[clock_count-BCAST_LATENCY]
              .trig_valid || u_matrix.g_column[column].u_column.u_head.trig_tag_q ==
              sent[clock_count-BCAST_LATENCY].trig_tag),
            $sformatf(
            "column head %0d trigger differs from bcast_i %0d clocks earlier", column, BCAST_LATENCY
            ));
      end
    end
  end

  // PIXEL CONFIGURATION MODEL
  response_t responses[$];
  int unsigned reads_checked = 0;
  int unsigned reads_unanswerable = 0;

  task automatic pixcfg(longint at, pixcfg_op_e op, int unsigned row, int unsigned column,
                        logic [MAX_CORE_COLS-1:0] columns, logic [CORE_SIZE-1:0] mask,
                        logic [PIXEL_CFG_W-1:0] fields, pixel_cfg_t data);
    pixcfg_req_t request;
    request = '0;
    request.op = op;
    request.row = PIX_ROW_W'(row);
    request.read_column = PIX_COL_W'(column);
    request.column_mask = columns;
    request.pixel_mask = mask;
    request.field_mask = fields;
    request.data = data;
    commands.push_back('{edge_index: at, request: request});
    if (op == PIXCFG_WRITE && row < PIXEL_ROWS) begin
      for (int col = 0; col < PIXEL_COLS; col++) begin
        if (columns[col/CORE_SIZE] && mask[col%CORE_SIZE]) begin
          cfg[row][col] = (cfg[row][col] & ~fields) | (data & fields);
        end
      end
    end
    if (op == PIXCFG_READ) begin
      if (row < PIXEL_ROWS && column < PIXEL_COLS) begin
        responses.push_back('{issued: at, data: cfg[row][column]});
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

  task automatic check_analog();
    for (int row = 0; row < PIXEL_ROWS; row++) begin
      for (int col = 0; col < PIXEL_COLS; col++) begin
        pixel_analog_t want;
        want.inject_en = cfg[row][col].inject_en;
        want.feedback_trim = cfg[row][col].feedback_trim;
        want.threshold_trim = cfg[row][col].threshold_trim;
        check(pixel_analog[row][col] == want, $sformatf(
              "pixel (%0d, %0d) drives %p, expected %p", row, col, pixel_analog[row][col], want));
      end
    end
  endtask

  task automatic wait_commands();
    while (commands.size() != 0) @(negedge clk);
    repeat (RESPONSE_LIMIT + 4) @(negedge clk);
  endtask

  // HIT-OR
  // Crossing n shows on hit_or_o through every clock of crossing n+2.
  int unsigned hit_or_checked = 0;
  int unsigned hit_or_ones = 0;

  always @(posedge clk) begin
    if (rst_n && clock_count > ORIGIN + 2 * PHASES) begin
      longint x;
      x = (clock_count - ORIGIN - 1) / PHASES - 1;
      if (x >= 1 && x <= planned_crossing) begin
        check(hit_or == hit_or_expected[x%HISTORY], $sformatf(
              "hit-OR %b in crossing %0d, expected %b from crossing %0d",
              hit_or,
              x + 2,
              hit_or_expected[x%HISTORY],
              x
              ));
        hit_or_checked++;
        hit_or_ones += (hit_or != '0);
      end
    end
  end

  // COLUMN OUTPUTS
  int unsigned records_seen = 0;
  int unsigned tokens_seen = 0;
  int unsigned token_count[MAX_TAGS];  // columns that delivered the token, per tag

  always @(posedge clk) begin
    if (rst_n) begin
      for (int column = 0; column < CORE_COLS; column++) begin
        lost_seen[column] += col_lost[column];
        if (col_valid[column] && col_ready[column]) begin
          if (expected[column].size() == 0) begin
            fail($sformatf("unexpected word %p in column %0d", col_word[column], column));
          end else begin
            check(col_word[column] == expected[column][0], $sformatf(
                  "column %0d word %p, expected %p", column, col_word[column], expected[column][0]
                  ));
            void'(expected[column].pop_front());
          end
          if (col_word[column].token) begin
            tokens_seen++;
            token_count[col_word[column].tag]++;
            if (token_count[col_word[column].tag] == CORE_COLS) begin
              token_count[col_word[column].tag] = 0;
              free_tags.push_back(col_word[column].tag);
            end
          end else begin
            records_seen++;
            if (col_word[column].core_row < CORE_ROWS) begin
              occupancy[column][col_word[column].core_row][col_word[column].region]--;
            end
          end
        end
      end
    end
  end

  task automatic drain(int unsigned limit);
    int unsigned waited;
    bit          busy;
    waited = 0;
    busy   = 1'b1;
    while (busy && waited < limit) begin
      @(negedge clk);
      waited++;
      busy = trigger_queue.size() != 0;
      for (int column = 0; column < CORE_COLS; column++) begin
        busy |= expected[column].size() != 0;
      end
    end
    for (int column = 0; column < CORE_COLS; column++) begin
      check(expected[column].size() == 0, $sformatf(
            "%0d words never left column %0d", expected[column].size(), column));
    end
  endtask

  task automatic check_loss();
    for (int column = 0; column < CORE_COLS; column++) begin
      check(lost_seen[column] == lost_expected[column], $sformatf(
            "column %0d counted %0d lost hits, expected %0d",
            column,
            lost_seen[column],
            lost_expected[column]
            ));
    end
  endtask

  // UPSETS
  int unsigned upsets = 0;
  int unsigned corrections = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      corrections += seu;
    end
  end

  function automatic longint crossing_now();
    return (clock_count - ORIGIN) / PHASES;
  endfunction

  task automatic wait_crossings(int unsigned count);
    repeat (count * PHASES) @(negedge clk);
  endtask

  initial begin
    longint                          at;
    longint                          x;
    pixel_cfg_t                      data;
    logic        [MAX_CORE_COLS-1:0] columns;
    int unsigned                     loss_cases;

    for (int row = 0; row < PIXEL_ROWS; row++) begin
      for (int col = 0; col < PIXEL_COLS; col++) begin
        cfg[row][col] = '{enable: 1'b1, default: '0};
        remaining[row][col] = 0;
        sample_now[row][col] = 1'b0;
        discriminator[row][col] = 1'b0;
      end
    end
    for (int column = 0; column < CORE_COLS; column++) begin
      lost_expected[column] = 0;
      lost_seen[column] = 0;
      for (int row = 0; row < CORE_ROWS; row++) begin
        for (int region = 0; region < REGIONS; region++) begin
          occupancy[column][row][region] = 0;
        end
      end
    end
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      free_tags.push_back(tag);
      token_count[tag] = 0;
    end
    bcast = '0;
    col_ready = '1;

    // Outputs held at zero in reset
    repeat (RESET_CLOCKS + 2) @(negedge clk);
    check(hit_or == '0 && col_valid == '0 && pixcfg_rsp == '0 && seu == 1'b0,
          "outputs not zero in reset");
    rst_n = 1'b1;
    repeat (ORIGIN - 8) @(negedge clk);
    check_analog();

    // Configuration writes over random core columns, a read on the next clock
    // and one more read later. Reads stay a response time apart, as the
    // register file sends them.
    at = clock_count + 2;
    for (int index = 0; index < 24; index++) begin
      int unsigned row;
      row = $urandom_range(0, PIXEL_ROWS - 1);
      columns = MAX_CORE_COLS'({$urandom, $urandom});
      if (index % 4 == 0) begin
        columns = '1;
      end
      for (int write = 0; write < 3; write++) begin
        pixcfg(at, PIXCFG_WRITE, (write == 2) ? row : $urandom_range(0, PIXEL_ROWS - 1), 0, columns,
               CORE_SIZE'($urandom), PIXEL_CFG_W'($urandom), pixel_cfg_t'($urandom));
        at += 1 + $urandom_range(0, 2) * (2 - write);
      end
      pixcfg(at, PIXCFG_READ, row, $urandom_range(0, PIXEL_COLS - 1), '0, '0, '0, '0);
      at += RESPONSE_LIMIT + 2;
      pixcfg(at, PIXCFG_READ, $urandom_range(0, PIXEL_ROWS - 1), $urandom_range(0, PIXEL_COLS - 1),
             '0, '0, '0, '0);
      at += RESPONSE_LIMIT + 2;
    end
    // Pixels outside the matrix answer nothing
    pixcfg(at, PIXCFG_READ, PIXEL_ROWS, 0, '0, '0, '0, '0);
    pixcfg(at + RESPONSE_LIMIT + 2, PIXCFG_READ, 0, PIXEL_COLS, '0, '0, '0, '0);
    pixcfg(at + 2 * RESPONSE_LIMIT + 4, PIXCFG_WRITE, PIXEL_ROWS + 3, 0, '1, '1, '1, '1);
    wait_commands();
    check_analog();

    // Hit-OR: pixels disabled for the regions, hit-OR on a sample, noise everywhere
    at = clock_count + 2;
    for (int row = 0; row < PIXEL_ROWS; row++) begin
      data = '0;
      pixcfg(at, PIXCFG_WRITE, row, 0, '1, '1, '1, data);
      data.hit_or_en = 1'b1;
      pixcfg(at + 1, PIXCFG_WRITE, row, 0,
             MAX_CORE_COLS'({$urandom, $urandom}) & MAX_CORE_COLS'({$urandom, $urandom}),
             CORE_SIZE'($urandom) & CORE_SIZE'($urandom), PIXEL_CFG_W'(1) << 11, data);
      at += 2;
    end
    wait_commands();
    check_analog();
    noise_percent = 1;
    wait_crossings(150);
    noise_percent = 0;
    wait_crossings(4);
    check(hit_or_ones > 20 && hit_or_ones + 20 < hit_or_checked, $sformatf(
          "hit-OR phase saw %0d crossings with a group high of %0d", hit_or_ones, hit_or_checked));

    // Every pixel enabled, hit-OR off
    at = clock_count + 2;
    data = '0;
    data.enable = 1'b1;
    for (int row = 0; row < PIXEL_ROWS; row++) begin
      pixcfg(at + row, PIXCFG_WRITE, row, 0, '1, '1, '1, data);
    end
    wait_commands();
    check_analog();
    first_crossing = crossing_now() + 2;

    // Loss: a leading edge in every crossing of one region in several cores
    loss_cases = 0;
    x = planned_crossing + 3;
    for (int column = 0; column < CORE_COLS; column++) begin
      int unsigned row;
      row = (3 * column + 1) % CORE_ROWS;
      if (column % 3 == 2) begin
        continue;
      end
      loss_cases++;
      for (int step = 0; step < MODEL_DEPTH + 3 + column % 2; step++) begin
        int unsigned prow;
        int unsigned pcol;
        prow = CORE_SIZE * row + 4 + step % 2;
        pcol = CORE_SIZE * column + 6;
        forced.push_back('{crossing: x + step, row: prow, col: pcol, length: 1});
        if (step % 2 == 1 && column % 4 == 0) begin
          forced.push_back('{crossing: x + step, row: prow, col: pcol + 1, length: 1});
        end
      end
    end
    while (planned_crossing < x + MODEL_DEPTH + 6) @(negedge clk);
    wait_crossings(EXPIRY + 4);
    check_loss();
    check(loss_cases > 0 && lost_expected[0] > 0, "the loss case lost nothing in the model");

    // Readout traffic with back-pressure and two upsets
    density = READOUT_DENSITY;
    trigger_percent = 40;
    ready_percent = 70;
    random_pulses = 1'b1;
    fork
      wait_crossings(CROSSINGS);
      begin
        wait_crossings(60);
        @(negedge clk);
        u_matrix.g_column[1].u_column.u_head.u_state.u_copy_b.value_q[TOKEN_DELAY-1] =
            !u_matrix.g_column[1].u_column.u_head.u_state.u_copy_b.value_q[TOKEN_DELAY-1];
        upsets++;
        wait_crossings(60);
        @(negedge clk);
        u_matrix.g_column[CORE_COLS-2].u_column.g_core[CORE_ROWS-1].u_core.u_readout.u_state
            .u_copy_a.value_q[REGIONS+TAG_W] = !u_matrix.g_column[CORE_COLS-2].u_column
            .g_core[CORE_ROWS-1].u_core.u_readout.u_state.u_copy_a.value_q[REGIONS+TAG_W];
        upsets++;
      end
    join
    random_pulses   = 1'b0;
    trigger_percent = 0;
    wait_crossings(EXPIRY + 4);
    ready_percent = 100;
    drain(20_000);
    check_loss();
    check(corrections == upsets, $sformatf(
          "%0d corrections reported for %0d upsets", corrections, upsets));
    check(responses.size() == 0, "configuration reads left unanswered");

    $display("matrix: %0d latency checks, %0d reads, %0d hit-OR crossings (%0d high), %0d records",
             latency_checked, reads_checked, hit_or_checked, hit_or_ones, records_seen);
    if (checks == 0 || latency_checked == 0 || reads_checked == 0 || tokens_seen == 0 ||
        reads_unanswerable == 0 || (MODEL_DEPTH != 0 && records_seen == 0)) begin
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
