`verilator_config
// =============================================================================
// waivers.vlt : lint waivers for the capture bench
// =============================================================================

// The package holds constants for every unit, and this bench uses few of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/kq_pkg.sv"

// The bench mixes int and longint arithmetic on cycles and byte offsets, and
// every widening there is intended.
lint_off -rule WIDTHEXPAND -file "*dv/unit/capture/*"

// Model processes update their queues and counters at once, so later
// statements of the same edge see the new values.
lint_off -rule BLKSEQ -file "*dv/unit/capture/*"

// Counters and settings of the bench start from their declared values.
lint_off -rule PROCASSINIT -file "*dv/unit/capture/*"

// The methods are gathered in one class inside the bench module.
lint_off -rule DECLFILENAME -file "*dv/unit/capture/kq_capture_tb.sv"

// Register words are read whole and a check may look at one field.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/capture/kq_capture_tb.sv"
