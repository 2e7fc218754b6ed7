# kq_barrier cover: a three-member release, a timeout of 7, a member failure
# beside another release and a member that halts in its arrival cycle while
# another member waits.

[options]
mode cover
depth 16

[engines]
smtbmc yices

[script]
read_slang --top kq_barrier_formal kq_pkg.sv kq_bar_if.sv kq_barrier.sv kq_barrier_formal.sv
prep -top kq_barrier_formal

[files]
../../../rtl/common/kq_pkg.sv
../../../rtl/common/kq_bar_if.sv
../../../rtl/issue/kq_barrier.sv
kq_barrier_formal.sv
