// Block FIFO in the 1R1W RAM with a two-entry prefetch stage at the read side.
`include "omr_assert.svh"

module omr_block_fifo
  import omr_pkg::*;
(
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   push_valid_i,
    input  block_t push_block_i,
    output logic   push_ready_o,
    output logic   pop_valid_o,
    output block_t pop_block_o,
    input  logic   pop_ready_i
);

  localparam int unsigned DEPTH = BLOCK_FIFO_DEPTH;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned PREFETCH_DEPTH = 2;
  localparam int unsigned PREFETCH_LEVEL_W = $clog2(PREFETCH_DEPTH + 1);

  logic push;
  logic pop;
  logic read;
  logic read_pending_q;  // RAM output holds a block for the prefetch stage
  logic [ADDR_W-1:0] write_addr_q;
  logic [ADDR_W-1:0] read_addr_q;
  logic [LEVEL_W-1:0] stored_q;  // written and not yet read from the RAM
  logic [LEVEL_W-1:0] total_q;  // every block held, prefetched ones included
  logic [PREFETCH_LEVEL_W-1:0] prefetch_count;
  logic prefetch_ready;
  logic [LEVEL_W-1:0] prefetch_used;  // prefetch entries held or on their way
  block_t ram_block;

  assign push_ready_o = (total_q != LEVEL_W'(DEPTH));
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  // READ AHEAD
  // Counting this clock's pop lets a read go out every clock at full rate
  // with only two prefetch entries.
  assign prefetch_used = LEVEL_W'(prefetch_count) + LEVEL_W'(read_pending_q);
  assign read = (stored_q != '0) &&
      (prefetch_used <= (pop ? LEVEL_W'(PREFETCH_DEPTH) : LEVEL_W'(PREFETCH_DEPTH - 1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q <= '0;
      read_addr_q <= '0;
      stored_q <= '0;
      total_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (push) begin
        write_addr_q <= write_addr_q + 1'b1;
      end
      if (read) begin
        read_addr_q <= read_addr_q + 1'b1;
      end
      stored_q <= stored_q + LEVEL_W'(push) - LEVEL_W'(read);
      total_q <= total_q + LEVEL_W'(push) - LEVEL_W'(pop);
      read_pending_q <= read;
    end
  end

  // STORAGE
  omr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(block_t))
  ) u_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (push),
      .write_addr_i(write_addr_q),
      .write_data_i(push_block_i),
      .read_i      (read),
      .read_addr_i (read_addr_q),
      .read_data_o (ram_block)
  );

  omr_fifo #(
      .T    (block_t),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(read_pending_q),
      .push_ready_o(prefetch_ready),
      .push_data_i (ram_block),
      .pop_valid_o (pop_valid_o),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_block_o),
      .count_o     (prefetch_count)
  );

  `OMR_ASSERT(a_prefetch_room, read_pending_q |-> prefetch_ready, clk_i, rst_ni)
  `OMR_ASSERT(a_total_range, total_q <= LEVEL_W'(DEPTH), clk_i, rst_ni)
  `OMR_ASSERT(a_total_sum,
              total_q == stored_q + LEVEL_W'(read_pending_q) + LEVEL_W'(prefetch_count), clk_i,
              rst_ni)
  `OMR_ASSERT(a_push_held, push_valid_i && !push_ready_o |=> push_valid_i && $stable(push_block_i),
              clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_pop_ready_known, pop_ready_i, clk_i, rst_ni)

endmodule
