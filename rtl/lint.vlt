`verilator_config
// ============================================================================
// lint.vlt : Verilator waivers, each with its reason
// ============================================================================


// The assertion macros disable on the reset that also clears the flops
// asynchronously, which Verilator reports as a mixed use of one net
lint_off -rule SYNCASYNCNET
