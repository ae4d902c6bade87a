// Latency and backlog checks of the formatter from its beat input to its block output.
`include "omr_assert.svh"

module omr_formatter_timing_check
  import omr_pkg::*;
#(
    parameter int unsigned CHUNK_W  = 76,
    parameter int unsigned FILL_W   = 8
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                evt_valid_i,
    input logic                evt_ready_i,
    input evt_kind_e           evt_kind_i,
    input logic                out_valid_i,      // block into the output register
    input logic                out_ready_i,
    input logic                service_go_i,
    input logic                flush_i,          // packer sends a partial last data block
    input logic [  FILL_W-1:0] fill_i,
    input logic                block_valid_i,
    input logic                block_ready_i,
    input block_t              block_i
);

  // A beat that has just entered the formatter is four clocks from its block
  // leaving. Ahead of a trailer taken in, three beats, the packer's bits and
  // two blocks can wait, which is nine event blocks at most. The bench may pair
  // records of two columns in a beat, so only the width of a chunk limits the
  // bits here.
  localparam int unsigned LATENCY = 4;
  localparam int unsigned MAX_AHEAD = 9;
  localparam int unsigned MAX_FILL = BLOCK_W - 1 + CHUNK_W;

  // CLOCKS AND COUNTS
  longint unsigned clock_q;
  longint unsigned written_q;  // event blocks out of the formatter
  logic            control_take;
  logic            written;
  logic            event_written;
  logic            control_written;
  logic            trailer_written;
  logic            enters;
  logic [     7:0] block_type;

  assign control_take = evt_valid_i && evt_ready_i && evt_kind_i != EVT_RECORDS;
  assign enters = out_valid_i && out_ready_i;
  assign written = block_valid_i && block_ready_i;
  assign block_type = block_i.payload[BLOCK_W-1-:8];
  assign event_written = written && !(block_i.control &&
                                      (block_type == BLK_READBACK || block_type == BLK_STATUS));
  assign control_written = written && block_i.control &&
      (block_type == BLK_HEADER || block_type == BLK_TRAILER);
  assign trailer_written = written && block_i.control && block_type == BLK_TRAILER;

  // QUEUES
  // Headers and trailers leave in the order they came in. Each trailer also
  // keeps the count of event blocks written when it was taken in.
  longint unsigned take_clock   [$];
  longint unsigned trailer_mark [$];
  bit              output_flush [$];
  bit              flush_before_q;  // last block written was a partial data block
  longint unsigned front_clock;
  longint unsigned front_mark;
  logic            front_valid;
  logic            mark_valid;
  logic            front_flush;
  logic            early_control;
  logic            early_flush_block;
  logic            early_trailer;
  longint unsigned ahead;
  logic            too_far_behind;

  always_comb begin
    front_valid = take_clock.size() != 0;
    front_clock = front_valid ? take_clock[0] : '0;
    mark_valid = trailer_mark.size() != 0;
    front_mark = mark_valid ? trailer_mark[0] : '0;
    front_flush = output_flush.size() != 0 && output_flush[0];
    ahead = written_q - front_mark;
    early_control = control_written && (!front_valid || clock_q < front_clock + LATENCY);
    early_flush_block = written && front_flush && (!front_valid || clock_q < front_clock + LATENCY);
    early_trailer = trailer_written && flush_before_q && clock_q < front_clock + LATENCY + 1;
    too_far_behind = trailer_written && (!mark_valid || ahead > MAX_AHEAD);
  end

  longint unsigned control_checked;
  longint unsigned control_at_once;
  longint unsigned flushes_checked;
  longint unsigned trailers_after_flush_at_once;
  longint unsigned trailers_checked;
  longint unsigned most_ahead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clock_q                      <= 0;
      written_q                    <= 0;
      flush_before_q               <= 1'b0;
      control_checked              <= 0;
      control_at_once              <= 0;
      flushes_checked              <= 0;
      trailers_after_flush_at_once <= 0;
      trailers_checked             <= 0;
      most_ahead                   <= 0;
      take_clock.delete();
      trailer_mark.delete();
      output_flush.delete();
    end else begin
      clock_q <= clock_q + 1;
      if (written && front_flush) flushes_checked <= flushes_checked + 1;
      if (control_written && front_valid) begin
        control_checked <= control_checked + 1;
        if (clock_q == front_clock + LATENCY) control_at_once <= control_at_once + 1;
        if (trailer_written && flush_before_q && clock_q == front_clock + LATENCY + 1) begin
          trailers_after_flush_at_once <= trailers_after_flush_at_once + 1;
        end
        void'(take_clock.pop_front());
      end
      if (trailer_written && mark_valid) begin
        trailers_checked <= trailers_checked + 1;
        if (ahead > most_ahead) most_ahead <= ahead;
        void'(trailer_mark.pop_front());
      end
      if (written) begin
        flush_before_q <= front_flush;
        void'(output_flush.pop_front());
      end
      if (enters) output_flush.push_back(!service_go_i && flush_i);
      if (control_take) take_clock.push_back(clock_q);
      if (evt_valid_i && evt_ready_i && evt_kind_i == EVT_TRAILER) begin
        trailer_mark.push_back(written_q + longint'(event_written));
      end
      if (event_written) written_q <= written_q + 1;
    end
  end

  `OMR_ASSERT(a_control_latency, !early_control, clk_i, rst_ni)
  `OMR_ASSERT(a_flush_block_latency, !early_flush_block, clk_i, rst_ni)
  `OMR_ASSERT(a_trailer_after_flush, !early_trailer, clk_i, rst_ni)
  `OMR_ASSERT(a_blocks_ahead, !too_far_behind, clk_i, rst_ni)
  `OMR_ASSERT(a_packer_bits, fill_i <= FILL_W'(MAX_FILL), clk_i, rst_ni)
  `OMR_COVER(c_control_at_once, control_written && front_valid && clock_q == front_clock + LATENCY,
             clk_i, rst_ni)

  final begin
    $display("%m: %0d headers and trailers checked (%0d at the least latency), %0d partial blocks, %0d trailers behind one at the least latency, %0d trailers checked for blocks ahead (at most %0d ahead)",
             control_checked, control_at_once, flushes_checked, trailers_after_flush_at_once,
             trailers_checked, most_ahead);
  end

endmodule

bind omr_formatter omr_formatter_timing_check #(
    .CHUNK_W(CHUNK_W),
    .FILL_W ($clog2(BLOCK_W + CHUNK_W + 1))
) u_formatter_timing_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .evt_valid_i  (evt_valid_i),
    .evt_ready_i  (evt_ready_o),
    .evt_kind_i   (evt_i.kind),
    .out_valid_i  (out_valid),
    .out_ready_i  (out_ready),
    .service_go_i (service_go),
    .flush_i      (u_packer.flush),
    .fill_i       (u_packer.fill_q),
    .block_valid_i(block_valid_o),
    .block_ready_i(block_ready_i),
    .block_i      (block_o)
);
