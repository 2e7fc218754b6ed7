# env_01: kq_env_mem with the reset value of desc_read_q set to one is
# equivalent to the unmodified unit.
# mutants.py runs this from the root of the row's copy, with the unmodified
# file under gold/. Both designs start with a reset cycle. The descriptor
# entries, the read flag and the reset net are kept out of the matched
# points, and the descriptor outputs share one partition with the host read
# data, in which the two flags differ only in the cycle after a reset, when
# every entry is zero. Wide buses are merged into one partition each to keep
# the number of runs small.
#
# A k-induction of that partition fails its step at depths 2 and 4 from
# states that no reset reaches, so it is proved with PDR, which finds its
# own strengthening. It takes about 15 minutes of processor time.

[gold]
read_slang --top kq_env_mem_eqy rtl/common/kq_pkg.sv rtl/common/kq_env_if.sv rtl/common/kq_mem_if.sv rtl/common/kq_env_share_if.sv rtl/common/kq_ram_sp.sv dv/formal/prog_fetch/fakeram7_256x256_box.sv gold/rtl/env/kq_env_mem.sv dv/mutants/kq_env_mem_eqy.sv
prep -top kq_env_mem_eqy
memory

[gate]
read_slang --top kq_env_mem_eqy rtl/common/kq_pkg.sv rtl/common/kq_env_if.sv rtl/common/kq_mem_if.sv rtl/common/kq_env_share_if.sv rtl/common/kq_ram_sp.sv dv/formal/prog_fetch/fakeram7_256x256_box.sv rtl/env/kq_env_mem.sv dv/mutants/kq_env_mem_eqy.sv
prep -top kq_env_mem_eqy
memory

[match kq_env_mem_eqy]
gold-nomatch started
gold-nomatch core_rst_n
gold-nomatch u_env_mem.rst_n
gold-nomatch *desc_read_q
gold-nomatch *entry_q*
gold-nomatch *desc_lines
gold-nomatch *desc_table
gold-nomatch env.desc

[partition kq_env_mem_eqy]
merge rd_data,env.rd_data,u_env_mem.rd_data_q
merge desc,count,rsp_rdata,host.rsp_rdata
merge u_env_mem.macro_addr,u_env_mem.g_macro*.u_ram.addr,u_env_mem.host_row,u_env_mem.row
merge u_env_mem.macro_rdata,u_env_mem.g_macro*.u_ram.rdata
merge host_wdata,host.wdata,u_env_mem.g_macro*.u_ram.wdata
merge host_line,host.line,u_env_mem.host_desc_line,u_env_mem.host_macro
merge rd_line,env.rd_line,u_env_mem.engine_line,u_env_mem.first,u_env_mem.second
merge env.count,share.count,share_count,u_env_mem.count_q

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
depth 4
pin kq_env_mem_eqy.count
