`verilator_config
// The package serves every unit, so any one build leaves some of its constants unused.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/omr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/omr_symbols_pkg.sv"
// One module per file, and the package files are named after their packages.
lint_off -rule DECLFILENAME -file "*/rtl/pkg/*"
// The register file counts its own corrections in SEU_REGS. Its correction
// pulse serves the unit testbench only, so the periphery leaves it open.
lint_off -rule PINCONNECTEMPTY -file "*/rtl/omr_periphery.sv" -match "*seu_o*"
// Assertions disable on the active-low reset that the flops use asynchronously.
// The assertion is not logic, so the mixed use is intended.
lint_off -rule SYNCASYNCNET
