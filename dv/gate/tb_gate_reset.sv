// Periphery netlist started from X: every output must be known once reset has passed through.
`timescale 1ns / 1ps

module tb_gate_reset;

  import omr_pkg::*;

  localparam int unsigned CORE_COLS = 56;
  localparam int unsigned RESET_CLOCKS = 16;
  localparam int unsigned SETTLE_CLOCKS = RESET_STAGES + 2;
  localparam int unsigned RUN_CLOCKS = 400;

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

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #1.5625 clk = ~clk;
  end

  // CHECKS
  int unsigned errors = 0;

  // Icarus hands $isunknown the stale top bits of the last 32-bit word of an
  // expression, so a concatenation that is not a whole number of words can
  // read as unknown. Each output is reduced with XOR instead, which gives X
  // when any bit is X or Z.
  function automatic string unknown_name(input logic parity, input string name);
    string flagged;
    flagged = "";
    if (parity === 1'bx) flagged = {" ", name};
    return flagged;
  endfunction

  task automatic check_known(input int unsigned cycle);
    string unknown_outputs;
    unknown_outputs = {
      unknown_name(^bx_clk, "bx_clk"),
      unknown_name(^lane_word, "lane_word"),
      unknown_name(^cal_inject, "cal_inject"),
      unknown_name(^cal_fine_delay, "cal_fine_delay"),
      unknown_name(^adc_select, "adc_select"),
      unknown_name(^adc_start, "adc_start"),
      unknown_name(^bcast, "bcast"),
      unknown_name(^col_ready, "col_ready")
    };
    if (unknown_outputs != "") begin
      errors++;
      if (errors <= 10) begin
        $display("cycle %0d: unknown%s", cycle, unknown_outputs);
        $display("  bx_clk=%b cal=%b/%b adc=%b/%b col_ready=%b", bx_clk, cal_inject,
                 cal_fine_delay, adc_select, adc_start, col_ready);
        $display("  lane_word=%h bcast=%h", lane_word, bcast);
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    repeat (RESET_CLOCKS) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (SETTLE_CLOCKS) @(posedge clk);
    for (int unsigned cycle = 0; cycle < RUN_CLOCKS; cycle++) begin
      @(negedge clk);
      check_known(cycle);
    end
    if (errors == 0) begin
      $display("gate_reset periphery: 1 passed, 0 failed");
    end else begin
      $display("gate_reset periphery: %0d unknown cycles", errors);
      $display("gate_reset periphery: 0 passed, 1 failed");
    end
    $finish;
  end

endmodule
