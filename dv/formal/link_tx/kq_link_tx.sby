# kq_link_tx: frames leave whole, a start word only after the last word of
# the frame before and idle words between frames. A waiting BEACON, ECHO_REQ
# or ECHO_RSP starts within 2 x LinkFrameWords cycles of its ready cycle, and
# never before it. A dropped BEACON or ECHO_REQ never starts.
# Unbounded proof (abc pdr) at the package sizes, with the CRC word left to
# kq_link_tx_crc. The trigger queue is never pushed while full, and a slot is
# pushed only while the other two are empty, so that the trigger queue is the
# only competition.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top kq_link_tx_formal -G CheckCrc=0 kq_pkg.sv kq_fifo.sv kq_link_crc.sv kq_link_tx.sv kq_link_tx_formal.sv
prep -top kq_link_tx_formal

[files]
../../../rtl/common/kq_pkg.sv
../../../rtl/common/kq_fifo.sv
../../../rtl/link/kq_link_crc.sv
../../../rtl/link/kq_link_tx.sv
kq_link_tx_formal.sv
