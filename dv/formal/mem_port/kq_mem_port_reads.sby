# kq_mem_port reads: one R burst per accepted AR, in AR order, with its own ID
# and RLAST on beat ARLEN + 1
# Bounded proof (abc bmc3) to depth 18 from reset at the package sizes, ARLEN
# up to 1, IDs 0 to 3, bursts in two lines of each region or an unmapped hole,
# with writes running alongside.

[options]
mode bmc
depth 18

[engines]
abc bmc3

[script]
read_slang -G CheckWrites=0 --top kq_mem_port_formal kq_pkg.sv kq_mem_if.sv kq_err_if.sv kq_fifo.sv kq_mem_beat.sv kq_mem_gather.sv kq_mem_write.sv kq_mem_read.sv kq_mem_port.sv kq_mem_port_formal.sv
prep -top kq_mem_port_formal

[files]
../../../rtl/common/kq_pkg.sv
../../../rtl/common/kq_mem_if.sv
../../../rtl/common/kq_err_if.sv
../../../rtl/common/kq_fifo.sv
../../../rtl/host/kq_mem_beat.sv
../../../rtl/host/kq_mem_gather.sv
../../../rtl/host/kq_mem_write.sv
../../../rtl/host/kq_mem_read.sv
../../../rtl/host/kq_mem_port.sv
kq_mem_port_formal.sv
