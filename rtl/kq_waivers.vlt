// =============================================================================
// kq_waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================

`verilator_config

// The package holds the constants of every unit and of the specification's
// timing tables, and some are read only by units not built in this release.
lint_off -rule UNUSEDPARAM -file "*rtl/common/kq_pkg.sv"

// Capture and readout are not built in this release, while the top-level
// ports are final, so their inputs have no reader yet.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kq_top.sv" -match "*m_axi_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/kq_top.sv" -match "*adc_*"

// RDO requests have no consumer until the readout is built.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/kq_rdo_if.sv"

// The stopped summary of the channels has no reader in this release.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/kq_run_if.sv" -match "*stopped*"
