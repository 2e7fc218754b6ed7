`verilator_config

// A unit bench reads few of the constants of the package, and Verilator
// reports the rest at their declaration.
lint_off -rule UNUSEDPARAM -file "*rtl/common/kq_pkg.sv"

// The model tasks take the port number as an int and use its low bit.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/link/kq_link_port_tb.sv"
