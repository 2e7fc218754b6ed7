# kq_fetch_supply cover: decode offers its first word exactly 6 cycles after
# a prime and 2 cycles after a swap restart.

[options]
mode cover
depth 16

[engines]
smtbmc yices

[script]
read_slang --top kq_fetch_supply_formal kq_pkg.sv kq_mem_if.sv kq_env_if.sv kq_instr_if.sv kq_ram_sp.sv fakeram7_256x256_free.sv kq_prog_fetch.sv kq_decode.sv kq_fetch_supply_formal.sv
prep -top kq_fetch_supply_formal

[files]
../../../rtl/common/kq_pkg.sv
../../../rtl/common/kq_mem_if.sv
../../../rtl/common/kq_env_if.sv
../../../rtl/common/kq_instr_if.sv
../../../rtl/common/kq_ram_sp.sv
fakeram7_256x256_free.sv
../../../rtl/fetch/kq_prog_fetch.sv
../../../rtl/fetch/kq_decode.sv
kq_fetch_supply_formal.sv
