// ADC sequencer: timed conversions over the enabled channels, one at a time.
`include "omr_assert.svh"

module omr_adc_sequencer
  import omr_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               bx_strobe_i,
    input  logic [ADC_CHANNELS-1:0]            adc_enable_i,
    input  logic [            15:0]            adc_interval_i,
    output logic [             2:0]            adc_select_o,
    output logic                               adc_start_o,
    input  logic                               adc_valid_i,
    input  logic [       ADC_W-1:0]            adc_data_i,
    output logic [ADC_CHANNELS-1:0][ADC_W-1:0] adc_result_o
);

  localparam int unsigned CHANNEL_W = $clog2(ADC_CHANNELS);

  `OMR_ASSERT_INIT(a_select_width, CHANNEL_W == 3)

  // INTERVAL TICKS
  logic [15:0] crossing_q;
  logic [15:0] crossing_d;
  logic        tick;

  assign tick = bx_strobe_i && (adc_interval_i != '0) &&
      (17'(crossing_q) + 17'd1 >= 17'(adc_interval_i));

  always_comb begin
    crossing_d = crossing_q;
    if (adc_interval_i == '0) begin
      crossing_d = '0;
    end else if (bx_strobe_i) begin
      crossing_d = tick ? '0 : crossing_q + 16'd1;
    end
  end

  // CHANNEL SELECTION
  logic                 started_q;
  logic [CHANNEL_W-1:0] select_q;
  logic [CHANNEL_W-1:0] origin;
  logic [CHANNEL_W-1:0] next_channel;

  assign origin = started_q ? select_q : CHANNEL_W'(ADC_CHANNELS - 1);

  always_comb begin
    next_channel = origin;
    for (int step = ADC_CHANNELS; step >= 1; step--) begin
      if (adc_enable_i[CHANNEL_W'(origin+CHANNEL_W'(step))]) begin
        next_channel = CHANNEL_W'(origin + CHANNEL_W'(step));
      end
    end
  end

  // START AND RESULT
  // At most one start waits for the converter. Ticks that fall while it waits
  // are merged into it, and a tick with no channel enabled is dropped.
  logic due_q;
  logic due_d;
  logic busy_q;
  logic start;
  logic start_q;

  // The next start may leave on the clock after the previous result.
  assign start = due_q && (!busy_q || adc_valid_i) && (adc_enable_i != '0);

  always_comb begin
    due_d = (due_q && !start) || tick;
    if (adc_interval_i == '0 || adc_enable_i == '0) begin
      due_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crossing_q <= '0;
      due_q      <= 1'b0;
      busy_q     <= 1'b0;
      start_q    <= 1'b0;
      started_q  <= 1'b0;
      select_q   <= '0;
    end else begin
      crossing_q <= crossing_d;
      due_q      <= due_d;
      start_q    <= start;
      if (start) begin
        busy_q    <= 1'b1;
        started_q <= 1'b1;
        select_q  <= next_channel;
      end else if (adc_valid_i) begin
        busy_q <= 1'b0;
      end
    end
  end

  // A result with no conversion outstanding is dropped. The converter can still
  // finish one that was started before a reset.
  logic [ADC_CHANNELS-1:0][ADC_W-1:0] result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else if (adc_valid_i && busy_q) begin
      result_q[select_q] <= adc_data_i;
    end
  end

  assign adc_select_o = select_q;
  assign adc_start_o  = start_q;
  assign adc_result_o = result_q;

  // ASSERTIONS
  `OMR_ASSERT(a_start_pulse, adc_start_o |=> !adc_start_o, clk_i, rst_ni)
  `OMR_ASSERT(a_start_busy, adc_start_o |-> busy_q, clk_i, rst_ni)
  `OMR_ASSERT(a_start_enabled, start |-> adc_enable_i[next_channel], clk_i, rst_ni)
  `OMR_ASSERT_KNOWN(a_start_known, adc_start_o, clk_i, rst_ni)

endmodule
