// Core of 8 x 8 pixels: 16 regions, their readout, one column stage and the pixel configuration.
`include "omr_assert.svh"

module omr_core
  import omr_pkg::*;
#(
    parameter int unsigned BUFFER_DEPTH = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [ROW_W-1:0] core_row_i,  // static
    input bcast_t bcast_i,  // spine tap, registered here
    input logic [CORE_SIZE-1:0][CORE_SIZE-1:0] discriminator_i,  // [row][col] inside the core
    output pixel_analog_t [CORE_SIZE-1:0][CORE_SIZE-1:0] pixel_analog_o,
    output hit_or_t hit_or_o,  // held for one crossing
    input logic up_valid_i,
    input col_word_t up_word_i,
    output logic up_ready_o,
    output logic down_valid_o,
    output col_word_t down_word_o,
    input logic down_ready_i,
    input logic [LOSS_W-1:0] lost_i,
    output logic [LOSS_W-1:0] lost_o,
    output pixcfg_rsp_t pixcfg_rsp_o,
    output logic seu_o  // triplicated state corrected
);

  localparam int unsigned REGIONS = REGIONS_PER_CORE;
  localparam int unsigned PIXELS = PIXELS_PER_REGION;
  localparam int unsigned REGION_COLS = CORE_SIZE / 2;

  // RESET DISTRIBUTION STAGE
  logic rst_n;

  omr_reset_sync #(
      .STAGES(1)
  ) u_reset_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // BROADCAST REGISTER
  bcast_t bcast_q;
  logic   bcast_seu;

  omr_bcast_reg u_bcast (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .d_i        (bcast_i),
      .q_o        (bcast_q),
      .corrected_o(bcast_seu)
  );

  // PIXEL CONFIGURATION
  pixel_cfg_t [CORE_SIZE-1:0][CORE_SIZE-1:0] cfg;
  logic       [CORE_SIZE-1:0][CORE_SIZE-1:0] sampled;  // second sampler stage, [row][col]

  omr_core_config u_config (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .core_row_i  (core_row_i),
      .op_i        (bcast_q.pixcfg.op),
      .row_i       (bcast_q.pixcfg.row),
      .read_col_i  (bcast_q.pixcfg.read_column[$clog2(CORE_SIZE)-1:0]),
      .pixel_mask_i(bcast_q.pixcfg.pixel_mask),
      .field_mask_i(bcast_q.pixcfg.field_mask),
      .data_i      (bcast_q.pixcfg.data),
      .cfg_o       (cfg),
      .rsp_o       (pixcfg_rsp_o)
  );

  for (genvar row = 0; row < CORE_SIZE; row++) begin : g_analog_row
    for (genvar col = 0; col < CORE_SIZE; col++) begin : g_analog_col
      assign pixel_analog_o[row][col] = '{
              inject_en: cfg[row][col].inject_en,
              feedback_trim: cfg[row][col].feedback_trim,
              threshold_trim: cfg[row][col].threshold_trim
          };
    end
  end

  // REGIONS
  logic [REGIONS-1:0]                        region_tagged;
  logic [REGIONS-1:0]                        region_readable;
  logic [REGIONS-1:0][PIXELS-1:0]            region_hit_map;
  logic [REGIONS-1:0][PIXELS-1:0][TOT_W-1:0] region_tot;
  logic [REGIONS-1:0]                        region_read;
  logic [REGIONS-1:0][       2:0]            region_lost;
  logic [REGIONS-1:0]                        region_loss;
  logic [REGIONS-1:0]                        region_match;
  logic [REGIONS-1:0][ TAG_W-1:0]            region_match_tag;
  logic [REGIONS-1:0][PIXELS-1:0]            region_sampled;  // second sampler stage
  logic [  TAG_W-1:0]                        read_tag;
  logic                                      read_active;

  for (genvar region = 0; region < REGIONS; region++) begin : g_region
    logic [PIXELS-1:0] discriminator;
    logic [PIXELS-1:0] enable;

    // Pixel p of region k sits at row 2*(k/4) + p/2 and column 2*(k%4) + p%2.
    for (genvar pixel = 0; pixel < PIXELS; pixel++) begin : g_pixel
      localparam int unsigned ROW = 2 * (region / REGION_COLS) + pixel / 2;
      localparam int unsigned COL = 2 * (region % REGION_COLS) + pixel % 2;
      assign discriminator[pixel] = discriminator_i[ROW][COL];
      assign enable[pixel] = cfg[ROW][COL].enable;
      assign sampled[ROW][COL] = region_sampled[region][pixel];
    end

    omr_pixel_region #(
        .BUFFER_DEPTH(BUFFER_DEPTH)
    ) u_region (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .bcast_i        (bcast_q),
        .discriminator_i(discriminator),
        .enable_i       (enable),
        .sampled_o      (region_sampled[region]),
        .read_tag_i     (read_tag),
        .read_active_i  (read_active),
        .tagged_o       (region_tagged[region]),
        .readable_o     (region_readable[region]),
        .hit_map_o      (region_hit_map[region]),
        .tot_o          (region_tot[region]),
        .read_i         (region_read[region]),
        .lost_o         (region_lost[region]),
        .loss_o         (region_loss[region]),
        .match_o        (region_match[region]),
        .match_tag_o    (region_match_tag[region])
    );
  end

  // READOUT AND COLUMN STAGE
  logic                  hold;
  logic                  token_take;
  logic      [TAG_W-1:0] token_tag;
  logic                  own_valid;
  col_word_t             own_word;
  logic                  own_ready;
  logic                  readout_seu;
  logic                  stage_seu;

  omr_core_readout u_readout (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .core_row_i   (core_row_i),
      .flush_i      (bcast_q.flush),
      .strobe_i     (bcast_q.bx_strobe),
      .trig_valid_i (bcast_q.trig_valid),
      .trig_tag_i   (bcast_q.trig_tag),
      .read_tag_o   (read_tag),
      .read_active_o(read_active),
      .tagged_i     (region_tagged),
      .readable_i   (region_readable),
      .hit_map_i    (region_hit_map),
      .tot_i        (region_tot),
      .read_o       (region_read),
      .match_i      (region_match),
      .match_tag_i  (region_match_tag),
      .token_take_i (token_take),
      .token_tag_i  (token_tag),
      .hold_o       (hold),
      .own_valid_o  (own_valid),
      .own_word_o   (own_word),
      .own_ready_i  (own_ready),
      .seu_o        (readout_seu)
  );

  omr_column_stage u_stage (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .flush_i      (bcast_q.flush),
      .hold_i       (hold),
      .up_valid_i   (up_valid_i),
      .up_word_i    (up_word_i),
      .up_ready_o   (up_ready_o),
      .token_take_o (token_take),
      .token_tag_o  (token_tag),
      .own_valid_i  (own_valid),
      .own_word_i   (own_word),
      .own_ready_o  (own_ready),
      .down_valid_o (down_valid_o),
      .down_word_o  (down_word_o),
      .down_ready_i (down_ready_i),
      .seu_o        (stage_seu)
  );

  // LOST HITS
  // The region counts are summed in a registered tree, then added to the chain
  // from the core above, so the chain add is the only 12-bit adder on its path.
  localparam int unsigned SUM_W = 3 + $clog2(REGIONS);

  logic [REGIONS/2-1:0][3:0] pair_sum;
  logic [REGIONS/4-1:0][4:0] quad_sum;
  logic [REGIONS/8-1:0][5:0] octet_sum;
  logic [    SUM_W-1:0]      core_lost_q;
  logic [   LOSS_W-1:0]      lost_q;

  always_comb begin
    for (int index = 0; index < REGIONS / 2; index++) begin
      pair_sum[index] = 4'(region_lost[2*index]) + 4'(region_lost[2*index+1]);
    end
    for (int index = 0; index < REGIONS / 4; index++) begin
      quad_sum[index] = 5'(pair_sum[2*index]) + 5'(pair_sum[2*index+1]);
    end
    for (int index = 0; index < REGIONS / 8; index++) begin
      octet_sum[index] = 6'(quad_sum[2*index]) + 6'(quad_sum[2*index+1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      core_lost_q <= '0;
      lost_q      <= '0;
    end else begin
      core_lost_q <= SUM_W'(octet_sum[0]) + SUM_W'(octet_sum[1]);
      lost_q      <= lost_i + LOSS_W'(core_lost_q);
    end
  end

  assign lost_o = lost_q;

  // HIT-OR GROUPS
  // Group g = 2*(row mod 2) + (col mod 2). Loaded from the second sampler
  // stage on the strobe, so the value holds for the following crossing. The
  // regions hold their loss bits for that crossing, so the loss bit loaded
  // here is one crossing behind the groups and ignores the hit-OR enables.
  hit_or_t hit_or_d;
  hit_or_t hit_or_q;

  always_comb begin
    hit_or_d = '0;
    for (int row = 0; row < CORE_SIZE; row++) begin
      for (int col = 0; col < CORE_SIZE; col++) begin
        hit_or_d.group[2*(row%2)+(col%2)] = hit_or_d.group[2*(row%2)+(col%2)] |
            (sampled[row][col] & cfg[row][col].hit_or_en);
      end
    end
    hit_or_d.lost = |region_loss;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      hit_or_q <= '0;
    end else if (bcast_q.bx_strobe) begin
      hit_or_q <= hit_or_d;
    end
  end

  assign hit_or_o = hit_or_q;

  // CORRECTIONS
  logic seu_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      seu_q <= 1'b0;
    end else begin
      seu_q <= readout_seu || stage_seu || bcast_seu;
    end
  end

  assign seu_o = seu_q;

  `OMR_ASSERT_INIT(a_region_geometry, REGIONS == (CORE_SIZE / 2) * (CORE_SIZE / 2))
  `OMR_ASSERT(a_lost_no_wrap, 32'(lost_i) + 32'(core_lost_q) < (32'(1) << LOSS_W), clk_i, rst_n)
  `OMR_ASSERT(a_flush_clears, bcast_q.flush |=> !down_valid_o && region_tagged == '0, clk_i, rst_n)
  `OMR_ASSERT_KNOWN(a_down_valid_known, down_valid_o, clk_i, rst_n)
  `OMR_ASSERT_KNOWN(a_hit_or_known, hit_or_o, clk_i, rst_n)
  `OMR_ASSERT(a_hit_or_held, !bcast_q.bx_strobe |=> $stable(hit_or_o), clk_i, rst_n)

endmodule
