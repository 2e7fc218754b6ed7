`verilator_config
// =============================================================================
// kq_stats_tb.vlt : lint waivers for the statistics bench
// =============================================================================

// The package holds constants for every unit, and this bench uses few of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/kq_pkg.sv"

// The bench drives only the window fields that the statistics read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/kq_window_if.sv"
