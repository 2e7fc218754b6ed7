dv/unit/link/kq_link_tb.vlt
rtl/common/kq_pkg.sv
rtl/common/kq_reg_if.sv
rtl/common/kq_err_if.sv
rtl/common/kq_align_if.sv
rtl/common/kq_link_trig_if.sv
rtl/link/kq_link_events.sv
rtl/link/kq_link_regs.sv
rtl/link/kq_link_echo.sv
rtl/link/kq_link_lock.sv
rtl/link/kq_link.sv
dv/unit/link/kq_link_port_model.sv
dv/sva/kq_link_events_chk.sv
dv/sva/kq_link_chk.sv
