// =============================================================================
// kq_cover_errlog.sv : error codes reaching the log
// =============================================================================

module kq_cover_errlog
  import kq_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      push,
    input err_code_e code
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Records
  // ===========================================================================

  c_illegal_opcode :
  cover property (push && code == ERR_ILLEGAL_OPCODE);
  c_illegal_field :
  cover property (push && code == ERR_ILLEGAL_FIELD);
  c_zero_duration :
  cover property (push && code == ERR_ZERO_DURATION);
  c_env_range :
  cover property (push && code == ERR_ENV_RANGE);
  c_short_end :
  cover property (push && code == ERR_SHORT_END);
  c_fetch_past_end :
  cover property (push && code == ERR_FETCH_PAST_END);
  c_sync_timeout :
  cover property (push && code == ERR_SYNC_TIMEOUT);
  c_bar_timeout :
  cover property (push && code == ERR_BAR_TIMEOUT);
  c_bar_member_halted :
  cover property (push && code == ERR_BAR_MEMBER_HALTED);
  c_cond_late :
  cover property (push && code == ERR_COND_LATE);
  c_cond_invalid :
  cover property (push && code == ERR_COND_INVALID);
  c_stale_result :
  cover property (push && code == ERR_STALE_RESULT);
  c_rdo_busy :
  cover property (push && code == ERR_RDO_BUSY);
  c_rdo_collision :
  cover property (push && code == ERR_RDO_COLLISION);
  c_rdo_update_mode :
  cover property (push && code == ERR_RDO_UPDATE_MODE);
  c_ro_clear_in_window :
  cover property (push && code == ERR_RO_CLEAR_IN_WINDOW);
  c_rdo_cut :
  cover property (push && code == ERR_RDO_CUT);
  c_trigger_glitch :
  cover property (push && code == ERR_TRIGGER_GLITCH);
  c_start_time :
  cover property (push && code == ERR_START_TIME);
  c_start_busy :
  cover property (push && code == ERR_START_BUSY);
  c_start_ro_clear :
  cover property (push && code == ERR_START_RO_CLEAR);
  c_reg_locked :
  cover property (push && code == ERR_REG_LOCKED);
  c_reg_value :
  cover property (push && code == ERR_REG_VALUE);
  c_mem_locked :
  cover property (push && code == ERR_MEM_LOCKED);
  c_mem_burst :
  cover property (push && code == ERR_MEM_BURST);
  c_soft_reset :
  cover property (push && code == ERR_SOFT_RESET);
  c_capture_overflow :
  cover property (push && code == ERR_CAPTURE_OVERFLOW);
  c_capture_write :
  cover property (push && code == ERR_CAPTURE_WRITE);
  c_sync_broken :
  cover property (push && code == ERR_SYNC_BROKEN);
  c_start_align :
  cover property (push && code == ERR_START_ALIGN);
  c_link_crc :
  cover property (push && code == ERR_LINK_CRC);
  c_link_frame :
  cover property (push && code == ERR_LINK_FRAME);
  c_link_echo :
  cover property (push && code == ERR_LINK_ECHO);
  c_link_rx_lost :
  cover property (push && code == ERR_LINK_RX_LOST);
  c_link_beacon :
  cover property (push && code == ERR_LINK_BEACON);
  c_link_timeout :
  cover property (push && code == ERR_LINK_TIMEOUT);
  c_link_rtt :
  cover property (push && code == ERR_LINK_RTT);
  c_link_late :
  cover property (push && code == ERR_LINK_LATE);
  c_link_unlocked :
  cover property (push && code == ERR_LINK_UNLOCKED);
  c_link_event_full :
  cover property (push && code == ERR_LINK_EVENT_FULL);
  c_link_tx_full :
  cover property (push && code == ERR_LINK_TX_FULL);
  c_link_gap :
  cover property (push && code == ERR_LINK_GAP);
  c_link_stop :
  cover property (push && code == ERR_LINK_STOP);

endmodule

bind kq_errlog kq_cover_errlog u_kq_cover_errlog (
    .clk  (clk),
    .rst_n(rst_n),
    .push (log_push),
    .code (log_push_data.code)
);
