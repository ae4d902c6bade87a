// Configuration of the 64 pixels of one core, with broadcast write and read.
`include "omr_assert.svh"

module omr_core_config
  import omr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [ROW_W-1:0] core_row_i,
    // request, already filtered by core column
    input pixcfg_op_e op_i,
    input logic [PIX_ROW_W-1:0] row_i,
    input logic [$clog2(CORE_SIZE)-1:0] read_col_i,
    input logic [CORE_SIZE-1:0] pixel_mask_i,
    input logic [PIXEL_CFG_W-1:0] field_mask_i,
    input pixel_cfg_t data_i,
    output pixel_cfg_t [CORE_SIZE-1:0][CORE_SIZE-1:0] cfg_o,  // [row][col] inside the core
    output pixcfg_rsp_t rsp_o
);

  localparam int unsigned IN_W = $clog2(CORE_SIZE);
  localparam pixel_cfg_t RESET_CFG = '{
      hit_or_en: 1'b0,
      inject_en: 1'b0,
      enable: 1'b1,
      feedback_trim: '0,
      threshold_trim: '0
  };

  // REQUEST DECODE
  logic                   row_hit;
  logic                   write;
  logic                   read;
  logic [       IN_W-1:0] row_in_core;
  logic [       IN_W-1:0] col_in_core;
  logic [PIXEL_CFG_W-1:0] field_data;

  assign row_hit = row_i[PIX_ROW_W-1:IN_W] == core_row_i;
  assign write = (op_i == PIXCFG_WRITE) && row_hit;
  assign read = (op_i == PIXCFG_READ) && row_hit;
  assign row_in_core = row_i[IN_W-1:0];
  assign col_in_core = read_col_i;
  assign field_data = data_i & field_mask_i;

  // STORAGE
  pixel_cfg_t [CORE_SIZE-1:0][CORE_SIZE-1:0] cfg_q;

  for (genvar row = 0; row < CORE_SIZE; row++) begin : g_row
    for (genvar col = 0; col < CORE_SIZE; col++) begin : g_col
      logic pixel_write;

      assign pixel_write = write && (row_in_core == IN_W'(row)) && pixel_mask_i[col];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          cfg_q[row][col] <= RESET_CFG;
        end else if (pixel_write) begin
          cfg_q[row][col] <= (cfg_q[row][col] & ~field_mask_i) | field_data;
        end
      end
    end
  end

  assign cfg_o = cfg_q;

  // READ RESPONSE
  pixcfg_rsp_t rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q.valid <= read;
      rsp_q.data  <= read ? cfg_q[row_in_core][col_in_core] : '0;
    end
  end

  assign rsp_o = rsp_q;

  `OMR_ASSERT(a_one_op, !(write && read), clk_i, rst_ni)
  `OMR_ASSERT(a_response_pulse, rsp_q.valid |=> !rsp_q.valid, clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_op_known, op_i, clk_i, rst_ni)

endmodule
