# kq_prog_fetch cover: write halves reach the armed shadow bank and the busy
# active bank, and a full-line write meets the arm.

[options]
mode cover
depth 12

[engines]
smtbmc yices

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
