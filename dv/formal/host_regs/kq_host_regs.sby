# kq_host_regs: no AXI4-Lite read is answered with SLVERR, whatever the
# register targets answer on the bus, a refused read included.
# Unbounded proof (abc pdr) with free AXI4-Lite inputs and target answers.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top kq_host_regs_formal kq_pkg.sv kq_reg_if.sv kq_err_if.sv kq_host_regs.sv kq_host_regs_formal.sv
prep -top kq_host_regs_formal

[files]
../../../rtl/common/kq_pkg.sv
../../../rtl/common/kq_reg_if.sv
../../../rtl/common/kq_err_if.sv
../../../rtl/host/kq_host_regs.sv
kq_host_regs_formal.sv
