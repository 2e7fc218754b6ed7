rtl/common/kq_pkg.sv
rtl/common/kq_bar_if.sv
rtl/common/kq_ctrl_if.sv
rtl/common/kq_err_if.sv
rtl/common/kq_instr_if.sv
rtl/common/kq_outcome_if.sv
rtl/common/kq_rdo_if.sv
rtl/common/kq_start_if.sv
rtl/common/kq_trig_if.sv
rtl/common/kq_fifo.sv
rtl/issue/kq_issue.sv
rtl/issue/kq_barrier.sv
dv/sva/kq_fifo_chk.sv
dv/sva/kq_issue_chk.sv
dv/sva/kq_barrier_chk.sv
dv/sva/kq_cover_issue.sv
