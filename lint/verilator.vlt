`verilator_config

// The assertions disable themselves with the released reset (disable iff),
// which Verilator counts as a synchronous use of that net. The register file
// also holds APB accesses in a wait state while the reset is asserted, through
// a continuous assignment that this check does not count. make lint runs the
// layout build once more with the assertions compiled out and without this
// waiver, so that any other synchronous use of the reset fails.
lint_off -rule SYNCASYNCNET -file "*rtl/vol_rst_sync.sv" -match "*u_rst_sync.release_q*"
