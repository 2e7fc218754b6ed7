# kq_mem_port B wait cover: the assumptions of the B wait proof reach an OKAY B
# of a multi-beat marked burst after its marked beat was answered.

[options]
mode cover
depth 18

[engines]
smtbmc yices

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
