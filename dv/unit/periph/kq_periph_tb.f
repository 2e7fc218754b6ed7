dv/unit/periph/kq_periph_tb.vlt
rtl/common/kq_pkg.sv
rtl/common/kq_reg_if.sv
rtl/common/kq_start_if.sv
rtl/common/kq_run_if.sv
rtl/common/kq_err_if.sv
rtl/common/kq_trig_if.sv
rtl/common/kq_align_if.sv
rtl/common/kq_link_trig_if.sv
rtl/common/kq_sync2.sv
rtl/common/kq_fifo.sv
rtl/periph/kq_timebase.sv
rtl/periph/kq_trigger.sv
rtl/periph/kq_errlog.sv
dv/sva/kq_fifo_chk.sv
dv/sva/kq_timebase_chk.sv
dv/sva/kq_trigger_chk.sv
dv/sva/kq_errlog_chk.sv
dv/sva/kq_cover_timebase.sv
dv/sva/kq_cover_trigger.sv
dv/sva/kq_cover_errlog.sv
