`verilator_config
// ============================================================================
// lint.vlt : Verilator waivers, each with its reason
// ============================================================================


// The assertion macros disable on the reset that also clears the flops
// asynchronously, which Verilator reports as a mixed use of one net
lint_off -rule SYNCASYNCNET

// Packages hold the constants and field helpers of every slice, and each
// build uses a subset of them; field helpers take whole header words
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/*"
