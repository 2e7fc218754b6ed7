`verilator_config
// =============================================================================
// waivers.vlt : lint waivers for the conditioning and channel benches
// =============================================================================

// The package holds constants for every unit, and a bench uses few of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/kq_pkg.sv"

// The readout package is compiled with the full file list, but a channel-only
// bench instantiates no readout module.
lint_off -rule UNUSEDPARAM -file "*rtl/readout/kq_ro_pkg.sv"

// The capture package is compiled with the full file list, but a channel-only
// bench instantiates no capture module.
lint_off -rule UNUSEDPARAM -file "*rtl/capture/kq_capture_pkg.sv"
