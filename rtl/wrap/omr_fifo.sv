// Flop FIFO with valid/ready on both sides.
`include "omr_assert.svh"

module omr_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_valid_i,
    output logic               push_ready_o,
    input  T                   push_data_i,
    output logic               pop_valid_o,
    input  logic               pop_ready_i,
    output T                   pop_data_o,
    output logic [COUNT_W-1:0] count_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  `OMR_ASSERT_INIT(a_depth_min, DEPTH >= 2)

  T                   mem_q  [DEPTH];
  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] write_ptr_d;
  logic [  PTR_W-1:0] read_ptr_q;
  logic [  PTR_W-1:0] read_ptr_d;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;
  logic               push;
  logic               pop;

  assign push_ready_o = (count_q != COUNT_W'(DEPTH));
  assign pop_valid_o = (count_q != '0);
  assign pop_data_o = mem_q[read_ptr_q];
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  // POINTERS
  always_comb begin
    write_ptr_d = write_ptr_q;
    read_ptr_d  = read_ptr_q;
    count_d     = count_q;
    if (push) begin
      write_ptr_d = (write_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
    end
    if (pop) begin
      read_ptr_d = (read_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;
    end
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      write_ptr_q <= write_ptr_d;
      read_ptr_q  <= read_ptr_d;
      count_q     <= count_d;
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[write_ptr_q] <= push_data_i;
    end
  end

  assign count_o = count_q;

  `OMR_ASSERT(a_count_range, count_q <= COUNT_W'(DEPTH), clk_i, rst_ni)
  `OMR_ASSERT(a_pop_stable, pop_valid_o && !pop_ready_i |=> pop_valid_o, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_push_known, push_valid_i, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_pop_known, pop_ready_i, clk_i, rst_ni)

endmodule
