rtl/common/kq_pkg.sv
rtl/common/kq_reg_if.sv
rtl/common/kq_outcome_if.sv
rtl/common/kq_window_if.sv
rtl/common/kq_result_if.sv
rtl/meas/kq_stats.sv
dv/sva/kq_stats_chk.sv
dv/unit/stats/kq_stats_wrap.sv
