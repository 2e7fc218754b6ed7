// =============================================================================
// kq_link_chk.sv : bound assertions for kq_link
// =============================================================================

module kq_link_chk
  import kq_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             follower,
    input link_state_e                      state,
    input logic                             events_empty,
    input logic                             events_full,
    input logic        [   NumTriggers-1:0] fire,
    input logic                             insert,
    input logic                             align_load,
    input time_t                            align_load_time,
    input logic                             align_stop,
    input logic                             align_taken,
    input logic                             align_refused,
    input logic                             echo_push,
    input logic                             down_trig_push,
    input logic                             down_trig_full,
    input logic                             down_beacon_push,
    input logic                             down_beacon_drop,
    input logic                             up_echo_drop,
    input logic        [  NumLinkLanes-1:0] lane_valid,
    input err_code_e                        lane_code       [NumLinkLanes],
    input logic        [ErrDetailWidth-1:0] lane_detail     [NumLinkLanes]
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Time-base load and stop
  // ===========================================================================

  a_load_queue_empty :
  assert property (align_load |-> events_empty && !insert)
  else $error("kq_link_chk: time-base load with the event queue in use");

  a_load_follower :
  assert property (align_load |-> follower && state == LINK_ALIGNING)
  else $error("kq_link_chk: load outside ALIGNING");

  a_load_single :
  assert property (align_load |=> !align_load)
  else $error("kq_link_chk: load held for two cycles");

  a_load_time_known :
  assert property (align_load |-> !$isunknown(align_load_time))
  else $error("kq_link_chk: unknown load time");

  a_answer_after_load :
  assert property (align_taken || align_refused |-> $past(align_load))
  else $error("kq_link_chk: load answered without a load");

  a_answer_one :
  assert property (!(align_taken && align_refused))
  else $error("kq_link_chk: load taken and refused");

  a_stop_single :
  assert property (align_stop |=> !align_stop)
  else $error("kq_link_chk: stop held for two cycles");

  // ===========================================================================
  // Port requests
  // ===========================================================================

  a_trigger_push_full :
  assert property (down_trig_push |-> !down_trig_full)
  else $error("kq_link_chk: DOWN trigger push while full");

  a_echo_follower :
  assert property (echo_push |-> follower)
  else $error("kq_link_chk: ECHO_REQ from a master");

  // The first request goes out in the cycle the follower leaves DOWN.
  a_echo_not_down :
  assert property (echo_push && state == LINK_DOWN |=> state == LINK_MEASURING)
  else $error("kq_link_chk: ECHO_REQ from a DOWN follower");

  // A follower may send its first BEACON in the cycle it enters LOCKED.
  a_beacon_locked :
  assert property (down_beacon_push |-> state == LINK_LOCKED ||
                                        (state == LINK_ALIGNING && align_taken))
  else $error("kq_link_chk: BEACON while not LOCKED");

  // A waiting BEACON is dropped in the cycle before a follower leaves LOCKED,
  // and a waiting ECHO_REQ in the cycle before the chip becomes master. A
  // drop is exact for a follower that is LOCKED in the next cycle.
  a_beacon_drop_loss :
  assert property (follower && state == LINK_LOCKED && $past(
      down_beacon_drop
  ) |=> state != LINK_LOCKED)
  else $error("kq_link_chk: BEACON dropped without a lock loss");

  a_beacon_drop_kept :
  assert property (follower && state == LINK_LOCKED && !$past(
      down_beacon_drop
  ) |=> state == LINK_LOCKED)
  else $error("kq_link_chk: lock loss without a BEACON drop");

  a_echo_drop_master :
  assert property (up_echo_drop |=> !follower)
  else $error("kq_link_chk: ECHO_REQ dropped without a change to master");

  a_echo_drop_kept :
  assert property (follower && !up_echo_drop |=> follower)
  else $error("kq_link_chk: change to master without an ECHO_REQ drop");

  // ===========================================================================
  // Log lanes
  // ===========================================================================

  // Each lane carries one record per cycle, so a record must be of its lane.
  function automatic logic code_of_lane(int lane, err_code_e code);
    case (lane)
      LinkLaneUpRx: return code inside {ERR_LINK_CRC, ERR_LINK_FRAME, ERR_LINK_ECHO};
      LinkLaneDownRx: return code inside {ERR_LINK_CRC, ERR_LINK_FRAME};
      LinkLaneLock:
      return code inside {ERR_LINK_RX_LOST, ERR_LINK_RTT, ERR_LINK_BEACON, ERR_LINK_TIMEOUT};
      LinkLaneDrop: return code inside {ERR_LINK_LATE, ERR_LINK_UNLOCKED, ERR_LINK_EVENT_FULL};
      LinkLaneTx: return code == ERR_LINK_TX_FULL;
      LinkLaneGap: return code == ERR_LINK_GAP;
      LinkLaneStop: return code == ERR_LINK_STOP;
      default: return 1'b0;
    endcase
  endfunction

  for (genvar k = 0; k < NumLinkLanes; k++) begin : g_lane
    a_lane_code :
    assert property (lane_valid[k] |-> code_of_lane(k, lane_code[k]))
    else $error("kq_link_chk: lane %0d carries code %0h", k, lane_code[k]);

    a_lane_known :
    assert property (lane_valid[k] |-> !$isunknown(lane_detail[k]))
    else $error("kq_link_chk: lane %0d detail unknown", k);

    a_lane_valid_known :
    assert property (!$isunknown(lane_valid[k]))
    else $error("kq_link_chk: lane %0d valid unknown", k);
  end

  a_stop_with_loss :
  assert property (lane_valid[LinkLaneStop] |-> lane_valid[LinkLaneLock])
  else $error("kq_link_chk: LINK_STOP without a lock loss");

  c_load :
  cover property (align_load);

  c_stop :
  cover property (align_stop);

  c_full :
  cover property (events_full);

  c_fire_two :
  cover property ($countones(fire) >= 2);

endmodule

bind kq_link kq_link_chk u_kq_link_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .follower        (follower),
    .state           (state),
    .events_empty    (events_empty),
    .events_full     (events_full),
    .fire            (trig.fire),
    .insert          (insert),
    .align_load      (align.load),
    .align_load_time (align.load_time),
    .align_stop      (align.stop),
    .align_taken     (align.taken),
    .align_refused   (align.refused),
    .echo_push       (echo_push),
    .down_trig_push  (down_trig_push),
    .down_trig_full  (down_trig_full),
    .down_beacon_push(down_beacon_push),
    .down_beacon_drop(down_beacon_drop),
    .up_echo_drop    (up_echo_drop),
    .lane_valid      (lane_valid),
    .lane_code       (lane_code),
    .lane_detail     (lane_detail)
);
