`verilator_config
// ============================================================================
// lint_waivers.vlt : Verilator waivers, each with its reason
// ============================================================================

// The package holds the shared definitions of the whole interface, and not
// every constant is used by the RTL (some serve the testbench and software)
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/pbd_pkg.sv"

// The synchronizer stages are the instance reset by design: they are reset
// asynchronously and released on the clock
lint_off -rule SYNCASYNCNET -file "*/rtl/common/pbd_rst_sync.sv"
