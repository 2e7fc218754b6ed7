`verilator_config

// A unit bench leaves some members of the shared interfaces and constants of
// the package unread, and Verilator reports them at their declaration.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/kq_*_if.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/common/kq_pkg.sv"

// The bench compares register fields and times with integer expectations.
lint_off -rule WIDTHEXPAND -file "*dv/unit/link/kq_link_tb.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/link/kq_link_tb.sv"

// The bench helpers take the chip or hop number as an int.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/link/kq_link_tb.sv" -match "*function variable*"
