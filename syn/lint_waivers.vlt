`verilator_config
// ============================================================================
// lint_waivers.vlt : Verilator waivers, each with its reason
// ============================================================================
