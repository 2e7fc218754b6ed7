dv/unit/cond/waivers.vlt
rtl/common/kq_pkg.sv
rtl/common/kq_iq_if.sv
rtl/common/kq_reg_if.sv
rtl/models/fakeregfile_64x64.sv
rtl/common/kq_ram_1r1w.sv
rtl/cond/kq_skew.sv
rtl/cond/kq_cond.sv
dv/sva/kq_cond_chk.sv
