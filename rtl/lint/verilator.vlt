`verilator_config

// Assertions name the reset in disable iff, which counts as a synchronous use
// of an asynchronous reset in this check.
lint_off -rule SYNCASYNCNET -file "*rtl/hm_reset_sync.sv" -match "*sync_q*"
lint_off -rule SYNCASYNCNET -file "*rtl/hm_top.sv" -match "*rst_ni*"

// FINE_STEPS is read by the testbenches and the delay-line model, not the RTL.
lint_off -rule UNUSEDPARAM -file "*rtl/hm_pkg.sv" -match "*FINE_STEPS*"
