`verilator_config
// The NCO reads only the frame fields of the control word.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/kq_ctrl_if.sv"
// The NCO reads only the delivery fields of the outcome view.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/kq_outcome_if.sv"
// The package holds constants for every unit.
lint_off -rule UNUSEDPARAM -file "*rtl/common/kq_pkg.sv"
