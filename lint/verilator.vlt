`verilator_config
// Assertions are disabled by the synchronized reset, which Verilator counts as a synchronous use of an asynchronous reset.
lint_off -rule SYNCASYNCNET
// The shared arbiter and FIFO offer outputs that most users leave open on purpose.
lint_off -rule PINCONNECTEMPTY -file "*" -match "*'grant_valid_o'*"
lint_off -rule PINCONNECTEMPTY -file "*" -match "*'grant_index_o'*"
lint_off -rule PINCONNECTEMPTY -file "*" -match "*'entry_o'*"
lint_off -rule PINCONNECTEMPTY -file "*" -match "*'read_index_o'*"
lint_off -rule PINCONNECTEMPTY -file "*" -match "*'level_o'*"
lint_off -rule PINCONNECTEMPTY -file "*" -match "*'full_o'*"
lint_off -rule PINCONNECTEMPTY -file "*" -match "*'grant_o'*"
