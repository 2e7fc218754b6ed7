# kq_errlog cover: two drops counted beside two records of lane 0, a read of
# the full log, a clear of two drops while a new drop is on its way to the
# counter, and a record read after three drops were cleared.

[options]
mode cover
depth 24

[engines]
smtbmc yices

[script]
read_slang --top kq_errlog_formal kq_pkg.sv kq_err_if.sv kq_reg_if.sv kq_run_if.sv kq_fifo.sv kq_errlog.sv kq_errlog_formal.sv
prep -top kq_errlog_formal
memory_map
opt -fast

[files]
../../../rtl/common/kq_pkg.sv
../../../rtl/common/kq_err_if.sv
../../../rtl/common/kq_reg_if.sv
../../../rtl/common/kq_run_if.sv
../../../rtl/common/kq_fifo.sv
../../../rtl/periph/kq_errlog.sv
kq_errlog_formal.sv
