// End-of-column FIFO for the merge harness with its stored words and pointers shown as outputs.
module omr_eoc_fifo_view
  import omr_pkg::*;
#(
    parameter  int unsigned COLUMN = 0,
    localparam int unsigned PTR_W  = $clog2(EOC_FIFO_DEPTH),
    localparam int unsigned FILL_W = $clog2(EOC_FIFO_DEPTH + 1)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            flush_i,
    input  logic                            col_valid_i,
    input  col_word_t                       col_word_i,
    output logic                            col_ready_o,
    output logic                            beat_valid_o,
    output tree_beat_t                      beat_o,
    input  logic                            beat_ready_i,
    output col_word_t  [EOC_FIFO_DEPTH-1:0] stored_o,      // with the voted token flag and tag
    output logic       [         PTR_W-1:0] write_ptr_o,
    output logic       [         PTR_W-1:0] read_ptr_o,
    output logic       [        FILL_W-1:0] fill_o,
    output logic                            held_o,
    output logic                            held_pair_o
);

  omr_eoc_fifo u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .column_i    (COL_W'(COLUMN)),
      .flush_i     (flush_i),
      .col_valid_i (col_valid_i),
      .col_word_i  (col_word_i),
      .col_ready_o (col_ready_o),
      .beat_valid_o(beat_valid_o),
      .beat_o      (beat_o),
      .beat_ready_i(beat_ready_i),
      .seu_o       ()
  );

  // CONTENTS
  for (genvar entry = 0; entry < EOC_FIFO_DEPTH; entry++) begin : g_entry
    always_comb begin
      stored_o[entry]       = u_fifo.mem_q[entry];
      stored_o[entry].token = u_fifo.guard_q[entry].token;
      stored_o[entry].tag   = u_fifo.guard_q[entry].tag;
    end
  end

  assign write_ptr_o = u_fifo.state_q.write_ptr;
  assign read_ptr_o  = u_fifo.state_q.read_ptr;
  assign fill_o      = u_fifo.state_q.fill;
  assign held_o      = u_fifo.state_q.held;
  assign held_pair_o = u_fifo.state_q.held_pair;

endmodule
