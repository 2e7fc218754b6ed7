# kq_outcome: a bit is pending from its owner until the delivery of its newest
# tag and is never usable while its window is open, a result with an old tag
# is stale and writes nothing, and a bit changes only on its own delivery.
# Unbounded proof (abc pdr) at the package sizes, 32 bits and 4-bit tags.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top kq_outcome_formal kq_pkg.sv kq_outcome.sv kq_outcome_formal.sv
prep -top kq_outcome_formal

[files]
../../../rtl/common/kq_pkg.sv
../../../rtl/meas/kq_outcome.sv
kq_outcome_formal.sv
