# kq_issue cover: a first decision 8 cycles after the prime with one word in
# the queue, a decision 5 cycles after a swap restart, and a halting word
# taken as the last word in the queue after decode has stopped.

[options]
mode cover
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang --top kq_issue_queue_formal kq_pkg.sv kq_instr_if.sv kq_ctrl_if.sv kq_start_if.sv kq_trig_if.sv kq_bar_if.sv kq_rdo_if.sv kq_outcome_if.sv kq_err_if.sv kq_fifo.sv kq_issue.sv kq_issue_queue_formal.sv
prep -top kq_issue_queue_formal

[files]
../../../rtl/common/kq_pkg.sv
../../../rtl/common/kq_instr_if.sv
../../../rtl/common/kq_ctrl_if.sv
../../../rtl/common/kq_start_if.sv
../../../rtl/common/kq_trig_if.sv
../../../rtl/common/kq_bar_if.sv
../../../rtl/common/kq_rdo_if.sv
../../../rtl/common/kq_outcome_if.sv
../../../rtl/common/kq_err_if.sv
../../../rtl/common/kq_fifo.sv
../../../rtl/issue/kq_issue.sv
kq_issue_queue_formal.sv
