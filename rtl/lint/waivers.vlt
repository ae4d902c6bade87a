`verilator_config
// The package serves every unit, so any one build leaves some of its constants unused.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/omr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/omr_symbols_pkg.sv"
// One module per file, and the package files are named after their packages.
lint_off -rule DECLFILENAME -file "*/rtl/pkg/*"
