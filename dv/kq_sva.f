dv/sva/kq_fifo_chk.sv
dv/sva/kq_prog_fetch_chk.sv
dv/sva/kq_decode_chk.sv
dv/sva/kq_issue_chk.sv
dv/sva/kq_barrier_chk.sv
dv/sva/kq_nco_chk.sv
dv/sva/kq_env_chk.sv
dv/sva/kq_env_mem_chk.sv
dv/sva/kq_env_host_chk.sv
dv/sva/kq_cond_chk.sv
dv/sva/kq_ch_regs_chk.sv
dv/sva/kq_host_regs_chk.sv
dv/sva/kq_mem_port_chk.sv
dv/sva/kq_timebase_chk.sv
dv/sva/kq_trigger_chk.sv
dv/sva/kq_errlog_chk.sv
dv/sva/kq_ro_demod_chk.sv
dv/sva/kq_meas_chk.sv
dv/sva/kq_rdo_arb_chk.sv
dv/sva/kq_iir_chk.sv
dv/sva/kq_iir_loop_chk.sv
dv/sva/kq_stats_chk.sv
dv/sva/kq_charge_sense_chk.sv
dv/sva/kq_capture_chk.sv
dv/sva/kq_cap_admit_chk.sv
dv/sva/kq_cap_rule_chk.sv
dv/sva/kq_axi_master_chk.sv
dv/sva/kq_link_port_chk.sv
dv/sva/kq_link_events_chk.sv
dv/sva/kq_link_chk.sv
dv/sva/kq_cover_top.sv
dv/sva/kq_cover_cond.sv
dv/sva/kq_cover_readout.sv
dv/sva/kq_cover_capture.sv
dv/sva/kq_cover_ch_regs.sv
dv/sva/kq_cover_nco.sv
dv/sva/kq_cover_issue.sv
dv/sva/kq_cover_errlog.sv
dv/sva/kq_cover_trigger.sv
dv/sva/kq_cover_timebase.sv
dv/sva/kq_cover_decode.sv
dv/sva/kq_cover_link_port.sv
