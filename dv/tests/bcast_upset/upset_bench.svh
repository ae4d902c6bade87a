// CLOCK AND RESET
logic   clk = 1'b0;
logic   rst_n = 1'b0;
longint cycle = 0;

always #5 clk = ~clk;

initial begin
  #1 $assertoff;
  repeat (RESET_CLOCKS) @(posedge clk);
  rst_n = 1'b1;
  repeat (4) @(posedge clk);
  $asserton;
end

always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > CYCLE_LIMIT) $fatal(1, "FAIL: cycle limit reached");
end

// CHECK BOOKKEEPING
int unsigned checks = 0;
int unsigned errors = 0;
bit          expect_damage = 1'b0;  // double upsets are running
int unsigned damage = 0;  // mismatches seen while they run

function automatic void fail(string message);
  errors++;
  if (errors <= 20) $display("FAIL at cycle %0d: %s", cycle, message);
endfunction

function automatic void check(bit condition, string message);
  checks++;
  if (!condition) fail(message);
endfunction

// A mismatch is an error with single upsets and the expected outcome with
// double ones.
function automatic void compare(bit condition, string message);
  checks++;
  if (!condition) begin
    if (expect_damage) damage++;
    else fail(message);
  end
endfunction

// UPSET SITES
// Each hook owns one triplicated register and flips the copies named by the
// upset event when the event names its site.
localparam int unsigned FLIP_W = 64;

bit [SITES-1:0] site_valid = '0;
int unsigned site_width[SITES];
int unsigned site_delay[SITES];  // clocks from the upset to its pulse
string site_name[SITES];
int unsigned flip_site;
logic [2:0] flip_copies;
logic [FLIP_W-1:0] flip_mask;
event flip_event;
int unsigned flip_count[SITES][3];  // per copy

`define UPSET_HOOK(ID, PATH, DELAY, NAME) \
initial begin \
  site_valid[ID] = 1'b1; \
  site_width[ID] = $bits(PATH.q_o); \
  site_delay[ID] = DELAY; \
  site_name[ID]  = NAME; \
  if (site_width[ID] > FLIP_W) $fatal(1, "FAIL: %s is wider than the flip mask", NAME); \
end \
always @(flip_event) begin \
  if (flip_site == ID) begin \
    if (flip_copies[0]) PATH.u_copy_a.value_q = PATH.u_copy_a.value_q ^ flip_mask; \
    if (flip_copies[1]) PATH.u_copy_b.value_q = PATH.u_copy_b.value_q ^ flip_mask; \
    if (flip_copies[2]) PATH.u_copy_c.value_q = PATH.u_copy_c.value_q ^ flip_mask; \
  end \
end

function automatic int unsigned random_site();
  int unsigned site;
  do site = $urandom_range(0, SITES - 1); while (!site_valid[site]);
  return site;
endfunction

// Flips one copy, or two copies alike, of one register on the clock now
// running. The bench books the correction pulse that the flip must cause.
task automatic upset(int unsigned site, bit twice);
  int unsigned bit_index;
  int unsigned first;
  bit_index = $urandom_range(0, site_width[site] - 1);
  flip_mask = FLIP_W'(1) << bit_index;
  if (!twice && $urandom_range(0, 3) == 0) begin
    flip_mask = {32'($urandom), 32'($urandom)};
    if (site_width[site] < FLIP_W) flip_mask &= (FLIP_W'(1) << site_width[site]) - 1;
    if (flip_mask == '0) flip_mask = FLIP_W'(1) << bit_index;
  end
  first = $urandom_range(0, 2);
  flip_copies = 3'b001 << first;
  if (twice) flip_copies |= 3'b001 << ((first + 1 + $urandom_range(0, 1)) % 3);
  for (int copy = 0; copy < 3; copy++) begin
    if (flip_copies[copy]) flip_count[site][copy]++;
  end
  flip_site = site;
  ->flip_event;
endtask

// REFERENCE
// The input of every clock is kept, and each output is compared with the
// input of its own number of clocks before.
localparam int unsigned HISTORY = 64;
bcast_t bcast = '0;
bcast_t sent[HISTORY];

initial foreach (sent[index]) sent[index] = '0;

function automatic bcast_t sent_before(int unsigned clocks);
  return (cycle < clocks) ? '0 : sent[(cycle-clocks)%HISTORY];
endfunction

// TRAFFIC
// Every field is random on every clock. Pixel configuration requests keep a
// gap, because a core answers one read at a time. A sample strobe is followed
// by a clock without a strobe and then a strobe, as the regions require.
int unsigned op_wait = 0;
int unsigned sample_lag = 0;  // clocks since the last sample strobe, while a strobe is due

function automatic bcast_t random_bcast();
  bcast_t next;
  next = '0;
  next.bx_strobe = 1'($urandom);
  next.bx_stamp = STAMP_W'($urandom);
  case (sample_lag)
    1: begin
      next.bx_strobe = 1'b0;
      sample_lag = 2;
    end
    2: begin
      next.bx_strobe = 1'b1;
      sample_lag = 0;
    end
    default: sample_lag = 0;
  endcase
  if (sample_lag == 0 && $urandom_range(0, 3) == 0) begin
    next.sample_strobe = 1'b1;
    sample_lag = 1;
  end
  next.expire_valid = 1'($urandom);
  next.expire_stamp = STAMP_W'($urandom);
  next.trig_valid = 1'($urandom);
  next.trig_stamp = STAMP_W'($urandom);
  next.trig_tag = TAG_W'($urandom);
  next.flush = $urandom_range(0, 15) == 0;
  next.tot_limit = TOT_W'($urandom);
  next.tw_enable = 1'($urandom);
  next.tw_threshold = TOT_W'($urandom);
  next.pixcfg.column_mask = MAX_CORE_COLS'({32'($urandom), 32'($urandom)});
  next.pixcfg.pixel_mask = CORE_SIZE'($urandom);
  next.pixcfg.row = PIX_ROW_W'($urandom_range(0, REQUEST_ROWS - 1));
  next.pixcfg.read_column = PIX_COL_W'($urandom_range(0, REQUEST_COLUMNS - 1));
  next.pixcfg.field_mask = PIXEL_CFG_W'($urandom);
  next.pixcfg.data = pixel_cfg_t'(PIXEL_CFG_W'($urandom));
  if (op_wait == 0 && $urandom_range(0, 3) == 0) begin
    next.pixcfg.op = ($urandom_range(0, 1) == 0) ? PIXCFG_WRITE : PIXCFG_READ;
    op_wait = OP_GAP;
  end else begin
    next.pixcfg.op = PIXCFG_NONE;
    if (op_wait > 0) op_wait--;
  end
  return next;
endfunction

function automatic void send_random();
  bcast = random_bcast();
  sent[cycle%HISTORY] = bcast;
endfunction

// RUN
int unsigned clocks = 20_000;
int unsigned double_upsets = 100;
int unsigned flips = 0;

// Single upsets, at most one per clock, until every copy of every site has
// been hit.
task automatic run_single_upsets();
  void'($value$plusargs("clocks=%d", clocks));
  void'($value$plusargs("double_upsets=%d", double_upsets));
  foreach (flip_count[site, copy]) flip_count[site][copy] = 0;

  repeat (START_CLOCK) @(negedge clk);
  repeat (clocks) begin
    @(negedge clk);
    send_random();
    if ($urandom_range(0, 3) != 0) begin
      flip(random_site(), 1'b0);
      flips++;
    end
  end

  for (int site = 0; site < SITES; site++) begin
    if (site_valid[site]) begin
      check(flip_count[site][0] > 0 && flip_count[site][1] > 0 && flip_count[site][2] > 0,
            $sformatf("%s was not upset in every copy", site_name[site]));
    end
  end
endtask

// Double upsets beat the vote. Each must show in a checked register, so the
// checks are known to see a wrong value. The design assertions see it too,
// so they are off from here on.
task automatic run_double_upsets();
  repeat (DOUBLE_GAP) begin
    @(negedge clk);
    send_random();
  end
  $assertoff;
  expect_damage = 1'b1;
  for (int round = 0; round < double_upsets; round++) begin
    int unsigned site;
    int unsigned damage_before;
    site = (round < SITES && site_valid[round]) ? round : random_site();
    damage_before = damage;
    for (int clock = 0; clock < DOUBLE_GAP; clock++) begin
      @(negedge clk);
      send_random();
      if (clock == 0) flip(site, 1'b1);
    end
    check(damage > damage_before, $sformatf("double upset of %s was not seen", site_name[site]));
  end
  expect_damage = 1'b0;
endtask

function automatic void report();
  $display("%0d single upsets over %0d clocks, %0d double upsets, %0d mismatches from them", flips,
           clocks, double_upsets, damage);
  if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
  else $display("TEST FAILED: %0d of %0d checks failed", errors, checks);
endfunction
