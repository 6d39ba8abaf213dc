`verilator_config
// Assertions are disabled by the synchronized reset, which Verilator counts as a synchronous use of an asynchronous reset.
lint_off -rule SYNCASYNCNET
