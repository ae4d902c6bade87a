package omr_tb_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  import omr_pkg::*;
  import omr_symbols_pkg::*;

`include "omr_tb_util.svh"
`include "omr_tb_cmd.svh"
`include "omr_tb_sensor.svh"
`include "omr_tb_link.svh"
`include "omr_tb_model.svh"
`include "omr_tb_lost.svh"
`include "omr_tb_env.svh"

endpackage
