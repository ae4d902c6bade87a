// Core netlist started from X: every control output must be known once reset has passed through.
`timescale 1ns / 1ps

module tb_gate_reset_core;

  import omr_pkg::*;

  localparam string UNIT = "core";
  localparam logic [ROW_W-1:0] CORE_ROW = ROW_W'(5);

  logic                                           clk;
  logic                                           rst_n;
  pixel_analog_t [CORE_SIZE-1:0][CORE_SIZE-1:0]   pixel_analog;
  hit_or_t                                        hit_or;
  logic                                           up_ready;
  logic                                           down_valid;
  col_word_t                                      down_word;
  logic          [LOSS_W-1:0]                     lost;
  pixcfg_rsp_t                                    pixcfg_rsp;
  logic                                           seu;

  omr_core u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .core_row_i     (CORE_ROW),
      .bcast_i        ('0),
      .discriminator_i('0),
      .pixel_analog_o (pixel_analog),
      .hit_or_o       (hit_or),
      .up_valid_i     (1'b0),
      .up_word_i      ('0),
      .up_ready_o     (up_ready),
      .down_valid_o   (down_valid),
      .down_word_o    (down_word),
      .down_ready_i   (1'b1),
      .lost_i         ('0),
      .lost_o         (lost),
      .pixcfg_rsp_o   (pixcfg_rsp),
      .seu_o          (seu)
  );

  // CHECKS
  // The column word and the configuration readback are data, so they count
  // only while their valid is high.
  function automatic string unknown_outputs();
    return {
      unknown_name(^pixel_analog, "pixel_analog"),
      unknown_name(^hit_or, "hit_or"),
      unknown_name(^up_ready, "up_ready"),
      unknown_name(^down_valid, "down_valid"),
      unknown_name(down_valid === 1'b1 ? ^down_word : 1'b0, "down_word"),
      unknown_name(^lost, "lost"),
      unknown_name(^pixcfg_rsp.valid, "pixcfg_rsp.valid"),
      unknown_name(pixcfg_rsp.valid === 1'b1 ? ^pixcfg_rsp.data : 1'b0, "pixcfg_rsp.data"),
      unknown_name(^seu, "seu")
    };
  endfunction

  task automatic show_outputs();
    $display("  hit_or=%b up_ready=%b down_valid=%b lost=%h pixcfg_rsp=%h seu=%b", hit_or, up_ready,
             down_valid, lost, pixcfg_rsp, seu);
  endtask

  `include "gate_reset_bench.svh"

endmodule
