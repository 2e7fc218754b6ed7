# kq_host_regs cover: a read answered OKAY with data, a read answered DECERR
# and a write with full strobes refused by its target with SLVERR.

[options]
mode cover
depth 10

[engines]
smtbmc yices

[script]
read_slang --top kq_host_regs_formal kq_pkg.sv kq_reg_if.sv kq_err_if.sv kq_host_regs.sv kq_host_regs_formal.sv
prep -top kq_host_regs_formal

[files]
../../../rtl/common/kq_pkg.sv
../../../rtl/common/kq_reg_if.sv
../../../rtl/common/kq_err_if.sv
../../../rtl/host/kq_host_regs.sv
kq_host_regs_formal.sv
