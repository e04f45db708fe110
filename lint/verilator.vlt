`verilator_config

// Assertions are disabled by the asynchronous reset, which Verilator counts
// as a synchronous use of the reset net
lint_off -rule SYNCASYNCNET
