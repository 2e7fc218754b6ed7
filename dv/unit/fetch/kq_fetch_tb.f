rtl/common/kq_pkg.sv
rtl/common/kq_mem_if.sv
rtl/common/kq_env_if.sv
rtl/common/kq_instr_if.sv
rtl/models/fakeram7_256x256.sv
rtl/common/kq_ram_sp.sv
rtl/fetch/kq_prog_fetch.sv
rtl/fetch/kq_decode.sv
dv/sva/kq_prog_fetch_chk.sv
dv/sva/kq_decode_chk.sv
