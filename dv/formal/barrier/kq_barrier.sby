# kq_barrier: every member of a released barrier is released in the same
# cycle, and a waiting channel that is not halted itself is released, halted
# or timed out no later than timeout + 2 cycles after its arrival, a timeout
# coming exactly then. A member halted while a channel waits, or in the cycle
# of its arrival, ends the wait with a member failure two cycles later and
# never with a release.
# Unbounded proof (abc pdr) with eight channels and timeouts of 1 to 7. A
# channel may halt in the cycle in which it arrives.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top kq_barrier_formal kq_pkg.sv kq_bar_if.sv kq_barrier.sv kq_barrier_formal.sv
prep -top kq_barrier_formal

[files]
../../../rtl/common/kq_pkg.sv
../../../rtl/common/kq_bar_if.sv
../../../rtl/issue/kq_barrier.sv
kq_barrier_formal.sv
