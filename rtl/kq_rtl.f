rtl/common/kq_pkg.sv
rtl/common/kq_reg_if.sv
rtl/common/kq_mem_if.sv
rtl/common/kq_instr_if.sv
rtl/common/kq_ctrl_if.sv
rtl/common/kq_iq_if.sv
rtl/common/kq_env_if.sv
rtl/common/kq_env_share_if.sv
rtl/common/kq_start_if.sv
rtl/common/kq_run_if.sv
rtl/common/kq_trig_if.sv
rtl/common/kq_bar_if.sv
rtl/common/kq_rdo_if.sv
rtl/common/kq_result_if.sv
rtl/common/kq_window_if.sv
rtl/common/kq_outcome_if.sv
rtl/common/kq_err_if.sv
rtl/common/kq_align_if.sv
rtl/common/kq_link_trig_if.sv
rtl/common/kq_gate.sv
rtl/common/kq_sync2.sv
rtl/common/kq_fifo.sv
rtl/common/kq_ram_sp.sv
rtl/common/kq_ram_1r1w.sv
rtl/link/kq_link_crc.sv
rtl/link/kq_link_rx.sv
rtl/link/kq_link_tx.sv
rtl/link/kq_link_port.sv
rtl/link/kq_link_events.sv
rtl/link/kq_link_regs.sv
rtl/link/kq_link_echo.sv
rtl/link/kq_link_lock.sv
rtl/link/kq_link.sv
rtl/fetch/kq_prog_fetch.sv
rtl/fetch/kq_decode.sv
rtl/issue/kq_issue.sv
rtl/issue/kq_barrier.sv
rtl/nco/kq_sincos_rom.sv
rtl/nco/kq_sincos.sv
rtl/nco/kq_nco.sv
rtl/env/kq_env_interp.sv
rtl/env/kq_env_mix.sv
rtl/env/kq_env.sv
rtl/env/kq_env_mem.sv
rtl/env/kq_env_host.sv
rtl/cond/kq_qmc.sv
rtl/cond/kq_fir_leaf.sv
rtl/cond/kq_fir_window.sv
rtl/cond/kq_fir.sv
rtl/cond/kq_iir_delay.sv
rtl/cond/kq_iir_feed.sv
rtl/cond/kq_iir_loop.sv
rtl/cond/kq_iir.sv
rtl/cond/kq_skew.sv
rtl/cond/kq_cond_mask.sv
rtl/cond/kq_cond_merge.sv
rtl/cond/kq_cond_dac.sv
rtl/cond/kq_cond.sv
rtl/channel/kq_ch_regs.sv
rtl/channel/kq_env_strap.sv
rtl/channel/kq_channel.sv
rtl/host/kq_host_regs.sv
rtl/host/kq_reg_xbar.sv
rtl/host/kq_mem_beat.sv
rtl/host/kq_mem_gather.sv
rtl/host/kq_mem_write.sv
rtl/host/kq_mem_read.sv
rtl/host/kq_mem_port.sv
rtl/periph/kq_timebase.sv
rtl/periph/kq_trigger.sv
rtl/periph/kq_errlog.sv
rtl/readout/kq_ro_pkg.sv
rtl/readout/kq_ro_regs.sv
rtl/readout/kq_weight_mem.sv
rtl/readout/kq_ro_nco.sv
rtl/readout/kq_ddc.sv
rtl/readout/kq_integrator.sv
rtl/readout/kq_discriminator.sv
rtl/readout/kq_charge_sense.sv
rtl/readout/kq_ro_schedule.sv
rtl/readout/kq_ro_stages.sv
rtl/readout/kq_ro_demod.sv
rtl/meas/kq_rdo_arb.sv
rtl/meas/kq_outcome.sv
rtl/meas/kq_meas.sv
rtl/meas/kq_stats.sv
rtl/capture/kq_capture_pkg.sv
rtl/capture/kq_cap_regs.sv
rtl/capture/kq_cap_raw.sv
rtl/capture/kq_cap_admit.sv
rtl/capture/kq_cap_burst.sv
rtl/capture/kq_capture.sv
rtl/top/kq_reset_tree.sv
rtl/top/kq_top.sv
