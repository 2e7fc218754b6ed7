# kq_outcome cover: an old result meets an open bit that holds a value, and a
# delivery of the second tag of a bit.

[options]
mode cover
depth 8

[engines]
smtbmc yices

[script]
read_slang --top kq_outcome_formal kq_pkg.sv kq_outcome.sv kq_outcome_formal.sv
prep -top kq_outcome_formal

[files]
../../../rtl/common/kq_pkg.sv
../../../rtl/meas/kq_outcome.sv
kq_outcome_formal.sv
