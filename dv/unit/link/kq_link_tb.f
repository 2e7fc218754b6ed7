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
rtl/common/kq_fifo.sv
rtl/link/kq_link_crc.sv
rtl/link/kq_link_rx.sv
rtl/link/kq_link_tx.sv
rtl/link/kq_link_port.sv
dv/sva/kq_fifo_chk.sv
dv/sva/kq_link_port_chk.sv
dv/sva/kq_link_events_chk.sv
dv/sva/kq_link_chk.sv
