`verilator_config
// The assertion mask serves the testbench only and is not part of the design.
coverage_off -file "*/rtl/pkg/omr_assert_pkg.sv"
