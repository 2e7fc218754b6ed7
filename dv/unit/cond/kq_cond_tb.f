dv/unit/cond/waivers.vlt
rtl/common/kq_pkg.sv
rtl/common/kq_iq_if.sv
rtl/common/kq_reg_if.sv
rtl/models/fakeregfile_64x64.sv
rtl/common/kq_ram_1r1w.sv
rtl/cond/kq_qmc.sv
rtl/cond/kq_fir_leaf.sv
rtl/cond/kq_fir_window.sv
rtl/cond/kq_fir.sv
rtl/cond/kq_iir_delay.sv
rtl/cond/kq_iir_feed.sv
rtl/cond/kq_iir_loop.sv
rtl/cond/kq_iir.sv
rtl/cond/kq_skew.sv
rtl/cond/kq_cond_mask.sv
rtl/cond/kq_cond_merge.sv
rtl/cond/kq_cond_dac.sv
rtl/cond/kq_cond.sv
dv/sva/kq_cond_chk.sv
dv/sva/kq_iir_chk.sv
dv/sva/kq_iir_loop_chk.sv
dv/unit/cond/kq_cond_ref_pkg.sv
