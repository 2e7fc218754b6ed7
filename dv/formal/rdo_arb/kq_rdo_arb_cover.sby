# kq_rdo_arb cover: a lower channel loses its input to a higher one, both
# inputs start windows while another announcement is rejected, and a window
# cut late on its way is refused while the other input starts one.

[options]
mode cover
depth 10

[engines]
smtbmc yices

[script]
read_slang --top kq_rdo_arb_formal kq_pkg.sv kq_rdo_arb.sv kq_rdo_arb_formal.sv
prep -top kq_rdo_arb_formal
memory_map
opt -fast

[files]
../../../rtl/common/kq_pkg.sv
../../../rtl/meas/kq_rdo_arb.sv
kq_rdo_arb_formal.sv
