`verilator_config
// =============================================================================
// kq_meas_tb.vlt : lint waivers for the measurement-unit bench
// =============================================================================

// The package holds constants for every unit, and this bench uses few of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/kq_pkg.sv"

// The reference model is a class inside its package, and Verilator expects a
// class to sit in a file of its own name.
lint_off -rule DECLFILENAME -file "*dv/unit/meas/kq_meas_ref_pkg.sv" -match "*meas_model*"
