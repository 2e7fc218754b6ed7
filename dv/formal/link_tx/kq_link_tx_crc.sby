# kq_link_tx_crc: word 5 of every frame is the CRC of words 0 to 4.
# Unbounded proof (smtbmc yices, k-induction at depth 10) at the package
# sizes, under the environment of kq_link_tx.

[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang --top kq_link_tx_formal -G CheckControl=0 kq_pkg.sv kq_fifo.sv kq_link_crc.sv kq_link_tx.sv kq_link_tx_formal.sv
prep -top kq_link_tx_formal

[files]
../../../rtl/common/kq_pkg.sv
../../../rtl/common/kq_fifo.sv
../../../rtl/link/kq_link_crc.sv
../../../rtl/link/kq_link_tx.sv
kq_link_tx_formal.sv
