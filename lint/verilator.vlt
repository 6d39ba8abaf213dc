`verilator_config
// The package holds constants shared by every unit, and not every build reads each one.
lint_off -rule UNUSEDPARAM -file "*/rtl/bby_pkg.sv"
// Assertions are disabled by the synchronized reset, which Verilator counts as a synchronous use of an asynchronous reset.
lint_off -rule SYNCASYNCNET
