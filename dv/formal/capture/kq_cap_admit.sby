# kq_cap_admit: no record is allocated over unread ring data (one record slot
# stays free, with RPTR as the admission counts it and the ring size of the
# cycle), the ring room while records are taken is exactly that of the ring
# rule, the FIFO and the staging queue never overflow, and every completed
# record is admitted or counted as dropped.
# Unbounded proof by k-induction (smtbmc yices, induction depth 6), ring sizes
# 4 KB to 64 KB with SIZE written in any cycle, four record sources, any RPTR
# value in any cycle, flushes of an error stop and of a capture reset, also in
# the first cycle of a drain.

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --top kq_cap_admit_formal kq_pkg.sv kq_capture_pkg.sv kq_cap_admit.sv kq_cap_admit_formal.sv
prep -top kq_cap_admit_formal

[files]
../../../rtl/common/kq_pkg.sv
../../../rtl/capture/kq_capture_pkg.sv
../../../rtl/capture/kq_cap_admit.sv
kq_cap_admit_formal.sv
