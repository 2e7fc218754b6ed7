# kq_rdo_arb cover: a lower channel loses its input to a higher one, and both
# inputs start windows while another announcement is rejected.

[options]
mode cover
depth 10

[engines]
smtbmc yices

[script]
read_slang --top kq_rdo_arb_formal kq_pkg.sv kq_rdo_arb.sv kq_rdo_arb_formal.sv
prep -top kq_rdo_arb_formal

[files]
../../../rtl/common/kq_pkg.sv
../../../rtl/meas/kq_rdo_arb.sv
kq_rdo_arb_formal.sv
