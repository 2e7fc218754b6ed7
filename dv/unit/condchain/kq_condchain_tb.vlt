`verilator_config
// =============================================================================
// kq_condchain_tb.vlt : lint waivers for the conditioning chain bench
// =============================================================================

// The package holds constants for every unit, and the bench uses few of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/kq_pkg.sv"
