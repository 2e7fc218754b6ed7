dv/unit/cond/waivers.vlt
-f rtl/kq_sim.f
dv/sva/kq_fifo_chk.sv
dv/sva/kq_prog_fetch_chk.sv
dv/sva/kq_decode_chk.sv
dv/sva/kq_issue_chk.sv
dv/sva/kq_nco_chk.sv
dv/sva/kq_env_chk.sv
dv/sva/kq_cond_chk.sv
dv/sva/kq_iir_chk.sv
dv/sva/kq_iir_loop_chk.sv
dv/sva/kq_ch_regs_chk.sv
dv/unit/cond/kq_cond_ref_pkg.sv
