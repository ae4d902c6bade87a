// Top-level bench for a chip built from the periphery and core netlists.
module tb_gate_top #(
    parameter int unsigned CORE_ROWS = 2,
    parameter int unsigned CORE_COLS = 2,
    parameter int unsigned BUFFER_DEPTH = 8,
    parameter int unsigned NUM_TAGS = 32,
    parameter int unsigned MAX_LATENCY = 500
);
  import omr_pkg::*;
  import omr_symbols_pkg::*;
  import omr_tb_pkg::*;

  `include "omr_tb_harness.svh"

  // TESTS
  // Only tests that reach the chip through its ports, since the netlists keep
  // none of the RTL's internal names.
  `include "top_main.svh"
  `include "top_regs.svh"

  // NETLIST SIZE AND VERSION
  // A netlist carries no parameters, and one from older RTL shifts the fields
  // of the broadcast, so both are caught here by the widths of ports.
  int unsigned netlist_cols;
  int unsigned periphery_bcast_w;
  int unsigned core_bcast_w;

  initial begin
    netlist_cols = $bits(u_dut.u_periphery.col_ready_o);
    periphery_bcast_w = $bits(u_dut.u_periphery.bcast_o);
    core_bcast_w = $bits(u_dut.u_matrix.g_column[0].u_column.g_core[0].u_core.bcast_i);
    if (netlist_cols != CORE_COLS) begin
      $fatal(1, "periphery netlist has %0d columns, bench built for %0d", netlist_cols, CORE_COLS);
    end
    if (periphery_bcast_w != $bits(bcast_t) || core_bcast_w != $bits(bcast_t)) begin
      $fatal(1, "netlist broadcast ports (%0d, %0d bits) differ from the RTL (%0d)",
             periphery_bcast_w, core_bcast_w, $bits(bcast_t));
    end
  end

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) $fatal(1, "no test named, pass +test=NAME");
    $display("gate-level test %s, %0d x %0d cores, buffer depth %0d, %0d tags, maximum latency %0d",
             name, CORE_ROWS, CORE_COLS, BUFFER_DEPTH, NUM_TAGS, MAX_LATENCY);
    case (name)
      "main":  test_main();
      "regs":  test_regs();
      default: $fatal(1, "unknown test %s", name);
    endcase
  end

endmodule
