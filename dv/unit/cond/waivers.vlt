`verilator_config
// =============================================================================
// waivers.vlt : lint waivers for the conditioning and channel benches
// =============================================================================

// The package holds constants for every unit, and a bench uses few of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/kq_pkg.sv"
