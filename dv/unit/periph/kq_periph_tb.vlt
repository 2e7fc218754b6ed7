`verilator_config

// A unit bench leaves some members of the shared interfaces and constants of
// the package unread, and Verilator reports them at their declaration.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/kq_*_if.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/common/kq_pkg.sv"

// The timebase bench forces the time base near the wrap, which Verilator
// counts as a second driver.
lint_off -rule MULTIDRIVEN -file "*rtl/periph/kq_timebase.sv" -match "*'now'*"
