# kq_issue: the instruction queue is never empty when a decision is taken.
# Unbounded proof (abc pdr) of the issue engine alone. Decode is assumed to
# offer a word in every cycle from 2 cycles after a swap restart and from 6
# cycles after a prime, while the channel stays busy and until a halting word
# has been pushed, and to pass only legal words with nonzero durations and an
# END of at least L_SWAP. kq_fetch_supply proves these for kq_prog_fetch and
# kq_decode. The time base is assumed to prime an idle channel only and to
# send one go per prime, no earlier than 7 cycles after it.

[options]
mode prove

[engines]
abc pdr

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
