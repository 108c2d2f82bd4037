`verilator_config
// ============================================================================
// lint.vlt : Verilator waivers, each with its reason
// ============================================================================

