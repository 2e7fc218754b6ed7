# kq_rdo_arb: the lowest announcer of a bit owns it and no other channel does,
# an accepted window has the lowest announcer of its input and of its bit, at
# most one window is accepted per input, and every other announcement is
# rejected three cycles later.
# Unbounded proof (abc pdr) at the package sizes, windows up to 15 cycles.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top kq_rdo_arb_formal kq_pkg.sv kq_rdo_arb.sv kq_rdo_arb_formal.sv
prep -top kq_rdo_arb_formal

[files]
../../../rtl/common/kq_pkg.sv
../../../rtl/meas/kq_rdo_arb.sv
kq_rdo_arb_formal.sv
