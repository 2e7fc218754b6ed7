rtl/common/kq_pkg.sv
rtl/common/kq_reg_if.sv
rtl/common/kq_rdo_if.sv
rtl/common/kq_window_if.sv
rtl/common/kq_result_if.sv
rtl/common/kq_outcome_if.sv
rtl/common/kq_err_if.sv
rtl/meas/kq_rdo_arb.sv
rtl/meas/kq_outcome.sv
rtl/meas/kq_meas.sv
dv/sva/kq_meas_chk.sv
dv/sva/kq_rdo_arb_chk.sv
dv/unit/meas/kq_meas_ref_pkg.sv
