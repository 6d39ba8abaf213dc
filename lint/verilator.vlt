`verilator_config
// The package holds constants shared by every unit, and not every build reads each one.
lint_off -rule UNUSEDPARAM -file "*/rtl/bby_pkg.sv"
