# kq_link_tx cover: a BEACON served right after a TRIGGER, one served in the
# last cycle of its two frame slots, an ECHO_RSP sent after a TRIGGER while
# the trigger queue is full, and a BEACON and an ECHO_REQ dropped while they
# wait behind another frame.

[options]
mode cover
depth 24

[engines]
smtbmc yices

[script]
read_slang --top kq_link_tx_formal kq_pkg.sv kq_fifo.sv kq_link_crc.sv kq_link_tx.sv kq_link_tx_formal.sv
prep -top kq_link_tx_formal

[files]
../../../rtl/common/kq_pkg.sv
../../../rtl/common/kq_fifo.sv
../../../rtl/link/kq_link_crc.sv
../../../rtl/link/kq_link_tx.sv
kq_link_tx_formal.sv
