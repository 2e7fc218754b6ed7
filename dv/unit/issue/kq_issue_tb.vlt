// =============================================================================
// kq_issue_tb.vlt : Verilator waivers for the issue testbench
// =============================================================================

`verilator_config

// The bench imports the whole package.
lint_off -rule UNUSEDPARAM -file "*rtl/common/kq_pkg.sv"

// The checking helpers widen every compared value to 64 bits.
lint_off -rule WIDTHEXPAND -file "*dv/unit/issue/kq_issue_tb.sv"

// The fetch model and monitor keep their bookkeeping in blocking variables.
lint_off -rule BLKSEQ -file "*dv/unit/issue/kq_issue_tb.sv"

// Builders take int arguments and compare only some struct fields.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/issue/kq_issue_tb.sv"

// No unit of this bench consumes the delivery strobes.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/kq_outcome_if.sv" -match "*delivered*"
