// Periphery netlist started from X: every output must be known once reset has passed through.
`timescale 1ns / 1ps

module tb_gate_reset;

  import omr_pkg::*;

  localparam string UNIT = "periphery";
  localparam int unsigned CORE_COLS = 56;

  logic                                     clk;
  logic                                     rst_n;
  logic                                     bx_clk;
  logic   [     LANES-1:0][LANE_WORD_W-1:0] lane_word;
  logic                                     cal_inject;
  logic   [CAL_FINE_W-1:0]                  cal_fine_delay;
  logic   [           2:0]                  adc_select;
  logic                                     adc_start;
  bcast_t                                   bcast;
  logic   [ CORE_COLS-1:0]                  col_ready;

  omr_periphery u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .chip_id_i       ('0),
      .cmd_nibble_i    ('0),
      .bx_clk_o        (bx_clk),
      .lane_word_o     (lane_word),
      .cal_inject_o    (cal_inject),
      .cal_fine_delay_o(cal_fine_delay),
      .adc_select_o    (adc_select),
      .adc_start_o     (adc_start),
      .adc_valid_i     (1'b0),
      .adc_data_i      ('0),
      .bcast_o         (bcast),
      .col_valid_i     ('0),
      .col_word_i      ('0),
      .col_ready_o     (col_ready),
      .col_lost_i      ('0),
      .lost_i          (1'b0),
      .pixcfg_rsp_i    ('0),
      .matrix_seu_i    (1'b0)
  );

  // CHECKS
  function automatic string unknown_outputs();
    return {
      unknown_name(^bx_clk, "bx_clk"),
      unknown_name(^lane_word, "lane_word"),
      unknown_name(^cal_inject, "cal_inject"),
      unknown_name(^cal_fine_delay, "cal_fine_delay"),
      unknown_name(^adc_select, "adc_select"),
      unknown_name(^adc_start, "adc_start"),
      unknown_name(^bcast, "bcast"),
      unknown_name(^col_ready, "col_ready")
    };
  endfunction

  task automatic show_outputs();
    $display("  bx_clk=%b cal=%b/%b adc=%b/%b col_ready=%b", bx_clk, cal_inject, cal_fine_delay,
             adc_select, adc_start, col_ready);
    $display("  lane_word=%h bcast=%h", lane_word, bcast);
  endtask

  `include "gate_reset_bench.svh"

endmodule
