// =============================================================================
// kq_env_tb.vlt : lint waivers for the envelope testbench
// =============================================================================

`verilator_config

// The bench does not read the interface members that only other units use.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/kq_*_if.sv"

// Bench helpers take int arguments and use only their low bits.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/env/kq_env_tb.sv"

// The package holds constants for every unit.
lint_off -rule UNUSEDPARAM -file "*rtl/common/kq_pkg.sv"
