dv/unit/link/kq_link_port_tb.vlt
rtl/common/kq_pkg.sv
rtl/common/kq_fifo.sv
rtl/link/kq_link_crc.sv
rtl/link/kq_link_rx.sv
rtl/link/kq_link_tx.sv
rtl/link/kq_link_port.sv
dv/sva/kq_fifo_chk.sv
dv/sva/kq_link_port_chk.sv
dv/sva/kq_cover_link_port.sv
