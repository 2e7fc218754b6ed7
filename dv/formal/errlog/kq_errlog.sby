# kq_errlog: every event on every lane is logged as a record, counted as a
# drop or still held, and the drop counter adds every drop until it saturates,
# also in the cycle of a clear. Every record pushed is read through LOG_INFO or
# still held, and every drop is in LOG_DROPS or was cleared from it.
# Unbounded proof (smtbmc yices, k-induction at depth 2) at the package sizes,
# with host reads and writes of every log register.

[options]
mode prove
depth 2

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
