`verilator_config

// Assertions name the reset in disable iff, which counts as a synchronous use
// of an asynchronous reset in this check.
lint_off -rule SYNCASYNCNET -file "*rtl/hm_reset_sync.sv" -match "*sync_q*"
lint_off -rule SYNCASYNCNET -file "*rtl/hm_dpc_top.sv" -match "*rst_ni*"

// BLOCK_CYCLES is read by the testbenches and the reference model, while the
// block counter of the RTL counts in BLOCK_BITS.
lint_off -rule UNUSEDPARAM -file "*rtl/hm_dpc_pkg.sv" -match "*BLOCK_CYCLES*"
