# kq_mem_port B wait: an OKAY B comes only after every beat of its burst has
# been written to the target and answered.
# Bounded proof (abc bmc3) to depth 18 from reset at the package sizes, AWLEN
# up to 3, IDs 0 to 3, bursts in two lines of each region or an unmapped hole,
# reads idle. W data is reduced to bit 0, which marks one beat of one freely
# chosen burst, and no later beat of that burst writes the marked byte again.

[options]
mode bmc
depth 18

[engines]
abc bmc3

[script]
read_slang -G CheckReads=0 -G CheckMarker=1 --top kq_mem_port_formal kq_pkg.sv kq_mem_if.sv kq_err_if.sv kq_fifo.sv kq_mem_beat.sv kq_mem_gather.sv kq_mem_write.sv kq_mem_read.sv kq_mem_port.sv kq_mem_port_formal.sv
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
