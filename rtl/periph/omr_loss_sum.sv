// Pipelined sum of the per-column lost-hit counts.
`include "omr_assert.svh"

module omr_loss_sum
  import omr_pkg::*;
#(
    parameter int unsigned CORE_COLS = 56
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic [CORE_COLS-1:0][    LOSS_W-1:0] col_lost_i,
    output logic [               LOSS_SUM_W-1:0] lost_o
);

  localparam int unsigned LEVELS = $clog2(CORE_COLS);
  localparam int unsigned LEAVES = 1 << LEVELS;

  // COLUMN REGISTERS
  // The counts come from the matrix, which is laid out apart, so they enter
  // a flop before the first add.
  logic [CORE_COLS-1:0][LOSS_W-1:0] col_lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_lost_q <= '0;
    end else begin
      col_lost_q <= col_lost_i;
    end
  end

  // ADDER TREE
  // One register per level keeps every stage to a single 18-bit add.
  logic [LEAVES-1:0][LOSS_SUM_W-1:0] leaf;
  logic [LEVELS-1:0][LEAVES-1:0][LOSS_SUM_W-1:0] sum_q;

  for (genvar column = 0; column < LEAVES; column++) begin : g_leaf
    if (column < CORE_COLS) begin : g_used
      assign leaf[column] = LOSS_SUM_W'(col_lost_q[column]);
    end else begin : g_pad
      assign leaf[column] = '0;
    end
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned NODES = LEAVES >> (level + 1);
    for (genvar node = 0; node < LEAVES; node++) begin : g_node
      if (node < NODES) begin : g_add
        logic [LOSS_SUM_W-1:0] left;
        logic [LOSS_SUM_W-1:0] right;
        if (level == 0) begin : g_first
          assign left  = leaf[2*node];
          assign right = leaf[2*node+1];
        end else begin : g_next
          assign left  = sum_q[level-1][2*node];
          assign right = sum_q[level-1][2*node+1];
        end
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            sum_q[level][node] <= '0;
          end else begin
            sum_q[level][node] <= left + right;
          end
        end
      end else begin : g_idle
        assign sum_q[level][node] = '0;
      end
    end
  end

  assign lost_o = sum_q[LEVELS-1][0];

  `OMR_ASSERT_KNOWN(a_lost_known, lost_o, clk_i, rst_ni)

endmodule
