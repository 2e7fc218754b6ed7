# kq_fifo: nothing lost, duplicated or reordered, full and empty exact
# Unbounded proof (abc pdr) at Width 4, Depth 4.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top kq_fifo_formal kq_fifo.sv kq_fifo_formal.sv
prep -top kq_fifo_formal

[files]
../../../rtl/common/kq_fifo.sv
kq_fifo_formal.sv
