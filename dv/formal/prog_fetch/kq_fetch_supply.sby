# kq_prog_fetch and kq_decode: while the channel stays busy, decode offers a
# word in every cycle from 2 cycles after a swap restart and from 6 cycles
# after a prime, until a halting word has been taken, and every word it
# offers without the halt flag has a known opcode, a nonzero duration where
# the opcode has one and an END duration of at least L_SWAP.
# Unbounded proof (k-induction, 10) at the package sizes, with free bank
# contents and descriptors, and with the memory port sending the write half of
# a read-modify-write in the cycle after its accepted read half answers. The
# line buffer, read-modify-write and stream invariants of the wrapper are
# proved with it.

[options]
mode prove
depth 10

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
