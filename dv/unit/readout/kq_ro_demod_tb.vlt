`verilator_config
// =============================================================================
// kq_ro_demod_tb.vlt : lint waivers for the readout bench
// =============================================================================

// The package holds constants for every unit, and a bench uses few of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/kq_pkg.sv"
