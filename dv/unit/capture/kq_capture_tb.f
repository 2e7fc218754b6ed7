rtl/common/kq_pkg.sv
rtl/common/kq_reg_if.sv
rtl/common/kq_err_if.sv
rtl/common/kq_result_if.sv
rtl/common/kq_fifo.sv
rtl/common/kq_ram_sp.sv
rtl/common/kq_ram_1r1w.sv
rtl/common/kq_sync2.sv
rtl/models/fakeram7_256x256.sv
rtl/models/fakeregfile_64x64.sv
dv/sva/kq_fifo_chk.sv
dv/sva/kq_axi_master_chk.sv
dv/unit/capture/kq_capture_ref_pkg.sv
dv/unit/capture/kq_axi_slave_mem.sv
