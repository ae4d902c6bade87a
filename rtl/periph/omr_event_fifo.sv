// Event-order FIFO of descriptors whose newest entry can be amended while a run is open.
`include "omr_assert.svh"

module omr_event_fifo
  import omr_pkg::*;
#(
    parameter  int unsigned DEPTH  = EVENT_FIFO_DEPTH,
    localparam int unsigned FILL_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input event_desc_t push_desc_i,
    input logic push_coalesced_i,
    input logic amend_i,  // rewrite the run count of the newest entry
    input logic [L1ID_W-1:0] amend_count_i,
    input logic amend_lost_i,  // ORed into the lost flag of the newest entry
    output logic desc_valid_o,
    output event_desc_t desc_o,
    output logic desc_coalesced_o,
    input logic desc_ready_i,
    output logic [FILL_W-1:0] count_o,
    output logic seu_o
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  `OMR_ASSERT_INIT(a_depth_pow2, DEPTH >= 4 && (DEPTH & (DEPTH - 1)) == 0)

  typedef struct packed {
    logic        coalesced;
    event_desc_t desc;
  } entry_t;

  typedef struct packed {
    logic [PTR_W-1:0]  write_ptr;
    logic [PTR_W-1:0]  read_ptr;
    logic [FILL_W-1:0] count;
  } pointers_t;

  // POINTERS
  pointers_t pointers_q;
  pointers_t pointers_d;
  logic      pop;

  assign desc_valid_o = (pointers_q.count != '0);
  assign pop          = desc_valid_o && desc_ready_i;

  always_comb begin
    pointers_d = pointers_q;
    if (push_i) begin
      pointers_d.write_ptr = pointers_q.write_ptr + 1'b1;
    end
    if (pop) begin
      pointers_d.read_ptr = pointers_q.read_ptr + 1'b1;
    end
    if (push_i && !pop) begin
      pointers_d.count = pointers_q.count + 1'b1;
    end else if (pop && !push_i) begin
      pointers_d.count = pointers_q.count - 1'b1;
    end
  end

  omr_tmr_reg #(
      .WIDTH($bits(pointers_t))
  ) u_pointer_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (1'b1),
      .d_i        (pointers_d),
      .q_o        (pointers_q),
      .corrected_o(seu_o)
  );

  // STORAGE
  entry_t             mem_q      [DEPTH];
  logic   [PTR_W-1:0] newest_ptr;

  assign newest_ptr = pointers_q.write_ptr - 1'b1;

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[pointers_q.write_ptr] <= '{coalesced: push_coalesced_i, desc: push_desc_i};
    end else if (amend_i) begin
      mem_q[newest_ptr].desc.run_count <= amend_count_i;
      mem_q[newest_ptr].desc.lost <= mem_q[newest_ptr].desc.lost || amend_lost_i;
    end
  end

  assign desc_o           = mem_q[pointers_q.read_ptr].desc;
  assign desc_coalesced_o = mem_q[pointers_q.read_ptr].coalesced;
  assign count_o          = pointers_q.count;

  // CHECKS
  // An amended entry is never the head, so the head holds still until it is taken.
  `OMR_ASSERT(a_push_room, push_i |-> pointers_q.count < FILL_W'(DEPTH), clk_i, rst_ni)
  `OMR_ASSERT(a_amend_not_head, amend_i |-> pointers_q.count >= FILL_W'(2), clk_i, rst_ni)
  `OMR_ASSERT(a_push_or_amend, !(push_i && amend_i), clk_i, rst_ni)
  `OMR_ASSERT(a_count_range, pointers_q.count <= FILL_W'(DEPTH), clk_i, rst_ni)
  `OMR_ASSERT(a_pointer_distance,
              pointers_q.write_ptr - pointers_q.read_ptr == PTR_W'(pointers_q.count), clk_i, rst_ni)
  `OMR_ASSERT(a_desc_stable, desc_valid_o && !desc_ready_i |=> desc_valid_o && $stable(desc_o)
                             && $stable(desc_coalesced_o), clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_desc_known, desc_valid_o ? {desc_coalesced_o, desc_o} : '0, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_ready_known, desc_ready_i, clk_i, rst_ni)

endmodule
