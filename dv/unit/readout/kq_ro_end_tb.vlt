`verilator_config
// =============================================================================
// kq_ro_end_tb.vlt : lint waivers for the window-end bench
// =============================================================================

// The package holds constants for every unit, and a bench uses few of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/kq_pkg.sv"

// The bench reads only the interface signals that the end rule decides.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/kq_*_if.sv"
