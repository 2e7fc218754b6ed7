`verilator_config
// =============================================================================
// kq_update_lock_tb.vlt : lint waivers for the update-lock bench
// =============================================================================

// The packages hold constants for every unit, and this bench uses few of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/kq_pkg.sv"

// The bench reads only the interface signals that the lock rule decides.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/kq_*_if.sv"
