rtl/common/kq_pkg.sv
rtl/common/kq_reg_if.sv
rtl/common/kq_mem_if.sv
rtl/common/kq_err_if.sv
rtl/common/kq_fifo.sv
rtl/host/kq_reg_xbar.sv
rtl/host/kq_host_regs.sv
rtl/host/kq_mem_beat.sv
rtl/host/kq_mem_gather.sv
rtl/host/kq_mem_write.sv
rtl/host/kq_mem_read.sv
rtl/host/kq_mem_port.sv
dv/sva/kq_fifo_chk.sv
dv/sva/kq_host_regs_chk.sv
dv/sva/kq_mem_port_chk.sv
