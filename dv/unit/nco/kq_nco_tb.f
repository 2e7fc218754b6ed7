rtl/common/kq_pkg.sv
rtl/common/kq_ctrl_if.sv
rtl/common/kq_outcome_if.sv
rtl/common/kq_iq_if.sv
rtl/nco/kq_sincos_rom.sv
rtl/nco/kq_sincos.sv
rtl/nco/kq_nco.sv
dv/sva/kq_nco_chk.sv
