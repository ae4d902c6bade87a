// Registered OR tree that gathers correction pulses from units spread along the periphery.
`include "omr_assert.svh"

module omr_seu_gather #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned GROUP = 8   // inputs per OR gate and register
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] seu_i,
    output logic             seu_o
);

  `OMR_ASSERT_INIT(a_width, WIDTH >= 1)
  `OMR_ASSERT_INIT(a_group, GROUP >= 2)

  // LEVEL SIZES
  // Level 0 is the input. Every further level holds one register per group
  // of the level below, until one register is left.
  function automatic int unsigned width_at(int unsigned level);
    int unsigned width;
    width = WIDTH;
    for (int unsigned l = 0; l < level; l++) begin
      width = (width + GROUP - 1) / GROUP;
    end
    return width;
  endfunction

  function automatic int unsigned level_count();
    int unsigned levels;
    levels = 1;
    while (width_at(
        levels
    ) > 1) begin
      levels++;
    end
    return levels;
  endfunction

  function automatic int unsigned level_base(int unsigned level);
    int unsigned base;
    base = 0;
    for (int unsigned l = 0; l < level; l++) begin
      base += width_at(l);
    end
    return base;
  endfunction

  localparam int unsigned LEVELS = level_count();
  localparam int unsigned NODES = level_base(LEVELS + 1);

  logic [NODES-1:0] node;

  assign node[WIDTH-1:0] = seu_i;

  // LEVELS
  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int unsigned IN_BASE = level_base(level - 1);
    localparam int unsigned IN_WIDTH = width_at(level - 1);
    localparam int unsigned OUT_BASE = level_base(level);

    for (genvar group = 0; group < width_at(level); group++) begin : g_group
      localparam int unsigned FIRST = group * GROUP;
      localparam int unsigned COUNT = (FIRST + GROUP <= IN_WIDTH) ? GROUP : IN_WIDTH - FIRST;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          node[OUT_BASE+group] <= 1'b0;
        end else begin
          node[OUT_BASE+group] <= |node[IN_BASE+FIRST+:COUNT];
        end
      end
    end
  end

  assign seu_o = node[NODES-1];

  `OMR_ASSERT_KNOWN(a_seu_known, seu_o, clk_i, rst_ni)

endmodule
