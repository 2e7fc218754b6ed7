// =============================================================================
// kq_waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================

`verilator_config

// The package holds the constants of every unit and of the specification's
// timing tables, and some are read only by units not built in this release.
lint_off -rule UNUSEDPARAM -file "*rtl/common/kq_pkg.sv"

// The readout reset state reaches the measurement unit through the window
// interface, so the demodulator's separate reset output has no reader here.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kq_top.sv" -match "*ro_in_reset*"

// The stopped summary of the channels has no reader in this release.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/kq_run_if.sv" -match "*stopped*"
