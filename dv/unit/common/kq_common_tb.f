rtl/models/fakeram7_256x256.sv
rtl/models/fakeregfile_64x64.sv
rtl/common/kq_sync2.sv
rtl/common/kq_fifo.sv
rtl/common/kq_ram_sp.sv
rtl/common/kq_ram_1r1w.sv
dv/sva/kq_fifo_chk.sv
