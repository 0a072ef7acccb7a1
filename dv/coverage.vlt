`verilator_config
// ============================================================================
// coverage.vlt : line coverage of the RTL only
// ============================================================================

// Testbench code is left out of line coverage, which also keeps the build
// short. Covergroups are not affected.
coverage_off -file "*/dv/*"
