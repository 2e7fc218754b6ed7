# kq_prog_fetch: no new host access reaches a locked program bank
# Unbounded proof (abc pdr) at the package sizes, two banks of 256 lines.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top kq_prog_fetch_formal kq_pkg.sv kq_mem_if.sv kq_ram_sp.sv fakeram7_256x256_box.sv kq_prog_fetch.sv kq_prog_fetch_formal.sv
prep -top kq_prog_fetch_formal

[files]
../../../rtl/common/kq_pkg.sv
../../../rtl/common/kq_mem_if.sv
../../../rtl/common/kq_ram_sp.sv
fakeram7_256x256_box.sv
../../../rtl/fetch/kq_prog_fetch.sv
kq_prog_fetch_formal.sv
