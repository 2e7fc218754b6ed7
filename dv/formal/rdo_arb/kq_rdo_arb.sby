# kq_rdo_arb: the lowest announcer of a bit owns it and no other channel does,
# an accepted window has the lowest announcer of its input and of its bit, at
# most one window is accepted per input, and every other announcement is
# rejected three cycles later. A granted window reaches the readout in its
# start cycle with the bit, set, length and tag of its own request, or is
# refused as cut when its channel or input was cut, no start comes without a
# grant, and no other window is granted on the input while it is uncut.
# Unbounded proof (smtbmc bitwuzla, k-induction at depth 7) at the package
# sizes, windows up to 15 cycles.

[options]
mode prove
depth 7

[engines]
smtbmc bitwuzla

[script]
read_slang --top kq_rdo_arb_formal kq_pkg.sv kq_rdo_arb.sv kq_rdo_arb_formal.sv
prep -top kq_rdo_arb_formal
memory_map
opt -fast

[files]
../../../rtl/common/kq_pkg.sv
../../../rtl/meas/kq_rdo_arb.sv
kq_rdo_arb_formal.sv
