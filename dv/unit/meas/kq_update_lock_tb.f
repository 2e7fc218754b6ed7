rtl/common/kq_pkg.sv
rtl/readout/kq_ro_pkg.sv
rtl/common/kq_reg_if.sv
rtl/common/kq_rdo_if.sv
rtl/common/kq_window_if.sv
rtl/common/kq_result_if.sv
rtl/common/kq_outcome_if.sv
rtl/common/kq_err_if.sv
rtl/common/kq_mem_if.sv
-y rtl/meas
-y rtl/readout
-y rtl/nco
-y rtl/common
-y rtl/models
+libext+.sv
dv/sva/kq_meas_chk.sv
dv/sva/kq_ro_demod_chk.sv
dv/sva/kq_charge_sense_chk.sv
