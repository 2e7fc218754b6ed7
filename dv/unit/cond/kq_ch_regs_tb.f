dv/unit/cond/waivers.vlt
rtl/common/kq_pkg.sv
rtl/common/kq_reg_if.sv
rtl/channel/kq_ch_regs.sv
dv/sva/kq_ch_regs_chk.sv
