// One-read one-write RAM with a registered read port.
`include "omr_assert.svh"

module omr_ram_1r1w #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 66,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] write_addr_i,
    input  logic [WIDTH-1:0]  write_data_i,
    input  logic              read_i,
    input  logic [ADDR_W-1:0] read_addr_i,
    output logic [WIDTH-1:0]  read_data_o
);

`ifdef OMR_ASAP7_MACROS
  // REGISTER-FILE MACRO TILES
  // The LEF of fakeregfile_128x64 is 1R1W with a write mask. The flow's own
  // Verilog of it is one-port, so dv/gate/ carries a model that matches the LEF.
  localparam int unsigned TILE_DEPTH = 128;
  localparam int unsigned TILE_WIDTH = 64;
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [ROWS-1:0][COLS*TILE_WIDTH-1:0] tile_data;
  logic [COLS*TILE_WIDTH-1:0] write_wide;
  logic [ROW_SEL_W-1:0] read_row_q;

  assign write_wide = {{(COLS * TILE_WIDTH - WIDTH) {1'b0}}, write_data_i};

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic row_write;
    logic row_read;
    assign row_write = write_i && (write_addr_i[ADDR_W-1:TILE_ADDR_W] == row);
    assign row_read = read_i && (read_addr_i[ADDR_W-1:TILE_ADDR_W] == row);
    for (genvar col = 0; col < COLS; col++) begin : g_col
      fakeregfile_128x64 u_macro (
          .wclk     (clk_i),
          .wen_in   (row_write),
          .waddr_in (write_addr_i[TILE_ADDR_W-1:0]),
          .wdata_in (write_wide[col*TILE_WIDTH+:TILE_WIDTH]),
          .wmask_in ({TILE_WIDTH{1'b1}}),
          .rclk     (clk_i),
          .ren_in   (row_read),
          .raddr_in (read_addr_i[TILE_ADDR_W-1:0]),
          .rdata_out(tile_data[row][col*TILE_WIDTH+:TILE_WIDTH])
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_row_q <= '0;
    end else if (read_i) begin
      read_row_q <= ROW_SEL_W'(read_addr_i >> TILE_ADDR_W);
    end
  end

  assign read_data_o = tile_data[read_row_q][WIDTH-1:0];
`else
  // BEHAVIOURAL MODEL
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] read_data_q;

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      mem_q[write_addr_i] <= write_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read_data_q <= mem_q[read_addr_i];
    end
  end

  assign read_data_o = read_data_q;
`endif

  `OMR_ASSERT(a_write_addr_range, !write_i || (32'(write_addr_i) < DEPTH), clk_i, rst_ni)
  `OMR_ASSERT(a_read_addr_range, !read_i || (32'(read_addr_i) < DEPTH), clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_write_known, write_i, clk_i, rst_ni)

endmodule
