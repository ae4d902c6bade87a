// CLOCK, RESET, STROBE
logic clk = 1'b0;
logic rst_n = 1'b0;
logic bx_strobe;
int unsigned phase_count;
longint unsigned cycle;

always #1 clk = ~clk;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) phase_count <= 0;
  else phase_count <= (phase_count + 1) % PHASES;
end
assign bx_strobe = rst_n && (phase_count == PHASES - 1);

always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > CYCLE_LIMIT) $fatal(1, "FAIL cycle limit reached");
end

// EVENT BUILDER PORTS
logic                           desc_valid;
event_desc_t                    desc;
logic                           desc_coalesced;
logic                           desc_ready;
logic        [FIFO_COUNT_W-1:0] desc_count;
logic                           evt_valid;
evt_beat_t                      evt;
logic                           evt_ready;
logic                           release_valid;
logic        [       TAG_W-1:0] release_tag;
logic                           recover;
logic                           flush;
logic        [     COUNT_W-1:0] event_limit;
logic        [            15:0] watchdog_limit;
logic                           truncated;
logic                           duplicate;
logic                           watchdog;
logic                           seu;

function automatic int unsigned chance(int unsigned percent);
  return $urandom_range(99) < percent;
endfunction

// The flush reaches the readout BCAST_LATENCY clocks after its launch in the
// first phase 5 after R.
localparam int unsigned FLUSH_PHASE = 5;

function automatic int unsigned clocks_to_flush(int unsigned phase_at_r);
  int unsigned launch = 1;
  while ((phase_at_r + launch) % PHASES != FLUSH_PHASE) launch++;
  return launch + BCAST_LATENCY;
endfunction
