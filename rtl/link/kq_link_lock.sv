// =============================================================================
// kq_link_lock.sv : link states, alignment, triggers and error lanes
// =============================================================================

module kq_link_lock
  import kq_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input time_t now,

    // settings and commands
    input logic                                 follower,
    input logic                                 stop_enable,
    input logic [LinkTrigLatencyValueWidth-1:0] trig_latency,
    input logic [   LinkIntervalValueWidth-1:0] beacon_interval,
    input logic [   LinkIntervalValueWidth-1:0] beacon_timeout,
    input logic                                 restart,
    input logic                                 trigger_command,
    input logic [              NumTriggers-1:0] trigger_lines,
    input logic                                 beacon_interval_written,
    input logic                                 echo_interval_written,
    input logic                                 follower_next,
    input logic                                 restart_next,
    input logic [   LinkIntervalValueWidth-1:0] beacon_timeout_next,

    // UP receive, event cycle a + L_LINK_CHECK
    input logic                      up_valid,
    input logic                      up_crc_error,
    input logic                      up_frame,
    input logic  [              3:0] up_type,
    input time_t                     up_field,
    input logic  [LinkWordWidth-1:0] up_payload,
    input logic                      up_on_time,
    input logic  [LinkWordWidth-1:0] up_offset,
    input time_t                     up_load_time,
    input logic                      up_late,
    input logic                      up_valid_next,
    input logic                      up_frame_next,
    input logic  [              3:0] up_type_next,
    input logic                      up_on_time_next,

    // DOWN receive, event cycle a + L_LINK_CHECK
    input logic       down_crc_error,
    input logic       down_frame,
    input logic [3:0] down_type,

    // echo requester
    input  logic                      echo_take,
    input  logic                      echo_differ,
    input  logic                      echo_error,
    input  logic [ErrDetailWidth-1:0] echo_error_detail,
    input  logic [LinkDelayWidth-1:0] echo_rtt,
    input  logic                      echo_differ_next,
    output logic                      echo_reply,
    output logic                      echo_active,
    output logic                      echo_cadence_restart,
    output logic                      echo_measuring,
    output logic                      echo_restart,
    output logic                      echo_clear,

    // event queue
    input  logic                    events_full,
    input  logic                    events_empty,
    output logic                    insert,
    output time_t                   insert_target,
    output logic  [NumTriggers-1:0] insert_lines,

    // DOWN transmit
    input  logic                      down_trig_full,
    input  logic  [LinkWordWidth-1:0] down_tx_word,
    output logic                      down_trig_push,
    output time_t                     down_trig_field,
    output logic  [LinkWordWidth-1:0] down_trig_payload,
    output logic                      down_beacon_push,
    output logic                      down_beacon_drop,
    output logic                      down_seq_load,
    output logic  [ LinkSeqWidth-1:0] down_seq_value,

    // UP transmit
    output logic up_echo_drop,

    // time base and triggers
           kq_align_if.link                   align,
    input  logic            [NumTriggers-1:0] pin_edge,
    output logic                              mark_broken,

    // status and counts
    output link_state_e                    state,
    output logic        [LinkSeqWidth-1:0] sequence_number,
    output logic                           crc_error_up,
    output logic                           crc_error_down,
    output logic        [             1:0] drops,

    // log lanes, one cycle after the event
    output logic      [  NumLinkLanes-1:0] lane_valid,
    output err_code_e                      lane_code  [NumLinkLanes],
    output logic      [ErrDetailWidth-1:0] lane_detail[NumLinkLanes]
);

  typedef logic [LinkSeqWidth-1:0] seq_t;
  typedef logic [NumTriggers-1:0] lines_t;
  typedef logic [LinkIntervalValueWidth-1:0] interval_t;

  localparam int OccupancyWidth = $clog2(LinkTrigQueueDepth + 1);
  localparam int BodyWidth = $clog2(LinkFrameWords);
  localparam logic PortUp = 1'b0;
  localparam logic PortDown = 1'b1;

  // ===========================================================================
  // Received frames
  // ===========================================================================

  logic   up_beacon;
  logic   up_trigger;
  logic   up_unexpected;
  logic   down_unexpected;
  seq_t   trigger_seq;
  lines_t trigger_frame_lines;
  seq_t   beacon_seq;

  // The UP port of a master is not used, so its frames and errors are ignored.
  assign up_beacon = follower && up_frame && up_type == FRAME_BEACON;
  assign up_trigger = follower && up_frame && up_type == FRAME_TRIGGER;
  assign echo_reply = follower && up_frame && up_type == FRAME_ECHO_RSP;
  assign up_unexpected = follower && up_frame && !(up_type inside {FRAME_BEACON, FRAME_TRIGGER,
                                                                   FRAME_ECHO_RSP});
  assign down_unexpected = down_frame && down_type != FRAME_ECHO_REQ;

  assign trigger_seq = up_payload[FrameTrigSeqLsb+:LinkSeqWidth];
  assign trigger_frame_lines = up_payload[FrameTrigLinesLsb+:NumTriggers];
  assign beacon_seq = up_payload[FrameBeaconSeqLsb+:LinkSeqWidth];

  assign crc_error_up = follower && up_crc_error;
  assign crc_error_down = down_crc_error;

  // ===========================================================================
  // Follower state
  // ===========================================================================

  link_state_e state_next;
  err_code_e   loss_code;
  logic        up_valid_last;
  logic        up_rise;
  logic        up_fall;
  logic        load_wait;
  logic        load_taken;
  logic        beacon_off;
  logic        beacon_good;
  logic        timeout;
  logic        lock_enter;
  logic        leave_locked;
  logic        locked_now;

  assign up_rise = up_valid && !up_valid_last;
  assign up_fall = !up_valid && up_valid_last;

  assign load_taken = load_wait && align.taken && state == LINK_ALIGNING;
  assign beacon_off = up_beacon && state == LINK_LOCKED && !up_on_time;
  assign beacon_good = up_beacon && state == LINK_LOCKED && up_on_time;

  // Every loss is logged on one lane, so the first cause in this order wins.
  always_comb begin
    state_next = state;
    loss_code  = ERR_NONE;
    if (!follower) begin
      state_next = LINK_LOCKED;
    end else if (restart) begin
      if (!up_valid) begin
        state_next = LINK_DOWN;
      end else if (echo_take) begin
        state_next = LINK_ALIGNING;
      end else begin
        state_next = LINK_MEASURING;
      end
    end else if (up_fall) begin
      state_next = LINK_DOWN;
      if (state != LINK_DOWN) begin
        loss_code = ERR_LINK_RX_LOST;
      end
    end else if (up_rise && state == LINK_DOWN) begin
      state_next = LINK_MEASURING;
    end else begin
      case (state)
        LINK_MEASURING: begin
          if (echo_take) begin
            state_next = LINK_ALIGNING;
          end
        end
        LINK_ALIGNING: begin
          if (echo_differ) begin
            state_next = LINK_MEASURING;
            loss_code  = ERR_LINK_RTT;
          end else if (load_taken) begin
            state_next = LINK_LOCKED;
          end
        end
        LINK_LOCKED: begin
          if (echo_differ) begin
            loss_code = ERR_LINK_RTT;
          end else if (beacon_off) begin
            loss_code = ERR_LINK_BEACON;
          end else if (timeout) begin
            loss_code = ERR_LINK_TIMEOUT;
          end
          if (loss_code != ERR_NONE) begin
            state_next = LINK_MEASURING;
          end
        end
        default: ;
      endcase
    end
  end

  // The frames of an event cycle meet the state after that cycle's change.
  assign lock_enter   = follower && state == LINK_ALIGNING && state_next == LINK_LOCKED;
  assign leave_locked = state == LINK_LOCKED && state_next != LINK_LOCKED;
  assign locked_now   = follower && state_next == LINK_LOCKED;

  // A master reads LOCKED, which is also the reset value.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= LINK_LOCKED;
      up_valid_last <= 1'b0;
    end else begin
      state         <= state_next;
      up_valid_last <= up_valid;
    end
  end

  // ===========================================================================
  // Echo control
  // ===========================================================================

  // A reply in the event cycle of a restart counts in MEASURING from the
  // cleared count, and one in the event cycle of a fall of valid counts for
  // nothing.
  assign echo_active = follower && state_next != LINK_DOWN;
  assign echo_measuring = follower && (restart ? up_valid : state == LINK_MEASURING && !up_fall);
  assign echo_restart = follower && restart;
  assign echo_clear = follower && (restart || up_fall || loss_code == ERR_LINK_BEACON ||
                                   loss_code == ERR_LINK_TIMEOUT);
  assign echo_cadence_restart = echo_active && (echo_interval_written || restart ||
      (state_next == LINK_MEASURING && state != LINK_MEASURING));

  // ===========================================================================
  // Alignment load, cycles a + 8 to L + 1
  // ===========================================================================

  logic  load_request;
  logic  load_stage;
  time_t load_stage_time;
  seq_t  load_seq;

  assign load_request = up_beacon && state == LINK_ALIGNING && state_next == LINK_ALIGNING &&
      !load_wait && events_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_wait  <= 1'b0;
      load_stage <= 1'b0;
      align.load <= 1'b0;
    end else begin
      load_stage <= load_request;
      align.load <= load_stage && state == LINK_ALIGNING;
      if (load_request) begin
        load_wait <= 1'b1;
      end else if (align.taken || align.refused || state != LINK_ALIGNING) begin
        load_wait <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_request) begin
      load_stage_time <= up_load_time;
      load_seq        <= beacon_seq;
    end
    if (load_stage) begin
      align.load_time <= load_stage_time;
    end
  end

  // ===========================================================================
  // Beacon timeout
  // ===========================================================================

  interval_t since_beacon;
  interval_t since_beacon_next;

  assign timeout = state == LINK_LOCKED && !beacon_good && since_beacon >= beacon_timeout;

  always_comb begin
    since_beacon_next = since_beacon;
    if (lock_enter || beacon_good) begin
      since_beacon_next = interval_t'(1);
    end else if (since_beacon != '1) begin
      since_beacon_next = since_beacon + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_beacon <= '0;
    end else begin
      since_beacon <= since_beacon_next;
    end
  end

  // ===========================================================================
  // Lock loss and role change of the next cycle
  // ===========================================================================

  // A frame chosen now starts in the next cycle, so a waiting BEACON or
  // ECHO_REQ is dropped one cycle ahead of the change. The loss terms are
  // exact only for a follower that is LOCKED in the next cycle, because no
  // BEACON waits in any other case.
  logic up_beacon_next;
  logic timeout_next;
  logic loss_next;

  assign up_beacon_next = up_frame_next && up_type_next == FRAME_BEACON;
  assign timeout_next = !(up_beacon_next && up_on_time_next) &&
      since_beacon_next >= beacon_timeout_next;
  assign loss_next = follower_next && (restart_next || (up_valid && !up_valid_next) ||
                                       echo_differ_next || (up_beacon_next && !up_on_time_next) ||
                                       timeout_next);

  assign down_beacon_drop = loss_next;
  assign up_echo_drop = follower && !follower_next;

  // ===========================================================================
  // DOWN trigger queue occupancy
  // ===========================================================================

  // The port gives only a full flag, which does not yet count a push still in
  // its pipeline. Frames are therefore counted from the accept decision until
  // their last word has left, which is never below the port's own count.
  logic [OccupancyWidth-1:0] occupancy;
  logic [     BodyWidth-1:0] tx_body;
  logic                      tx_trigger;
  logic                      trigger_sent;
  logic                      down_room;
  logic                      forward;
  logic                      master_accept;

  assign trigger_sent = tx_trigger && tx_body == BodyWidth'(1);
  assign down_room = !down_trig_full && occupancy < OccupancyWidth'(LinkTrigQueueDepth);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_body    <= '0;
      tx_trigger <= 1'b0;
      occupancy  <= '0;
    end else begin
      if (tx_body != '0) begin
        tx_body <= tx_body - 1'b1;
      end else if (down_tx_word[LinkWordWidth-1-:12] == LinkStartMark) begin
        tx_body    <= BodyWidth'(LinkFrameWords - 1);
        tx_trigger <= down_tx_word[3:0] == FRAME_TRIGGER;
      end
      occupancy <= occupancy + OccupancyWidth'(forward || master_accept) -
          OccupancyWidth'(trigger_sent);
    end
  end

  // ===========================================================================
  // Follower triggers, event cycle a + 8
  // ===========================================================================

  seq_t expected;
  seq_t expected_now;
  logic unlocked_drop;
  logic trigger_gap;
  logic beacon_gap;
  logic forward_full;
  logic late_drop;
  logic full_drop;
  logic deliver;

  assign expected_now = lock_enter ? load_seq : expected;

  assign unlocked_drop = up_trigger && !locked_now;
  assign trigger_gap = up_trigger && locked_now && trigger_seq != expected_now;
  assign forward = up_trigger && locked_now && down_room;
  assign forward_full = up_trigger && locked_now && !down_room;
  assign late_drop = up_trigger && locked_now && up_late;
  assign full_drop = up_trigger && locked_now && !up_late && events_full;
  assign deliver = up_trigger && locked_now && !up_late && !events_full;
  assign beacon_gap = beacon_good && locked_now && beacon_seq != expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected <= '0;
    end else if (up_trigger && locked_now) begin
      expected <= trigger_seq + 1'b1;
    end else if (beacon_gap) begin
      expected <= beacon_seq;
    end else if (lock_enter) begin
      expected <= load_seq;
    end
  end

  // ===========================================================================
  // Master link edges, cycles E + 1 and E + 2
  // ===========================================================================

  logic   command_pending;
  lines_t command_lines;
  lines_t edge_lines;
  logic   edge_valid;
  lines_t edge_held_lines;
  time_t  edge_target;
  seq_t   master_seq;
  seq_t   master_next;
  logic   follower_last;
  logic   master_drop;

  // The pin edges of cycle E arrive in E + 1, so the command is held one cycle
  // to meet them.
  assign edge_lines = pin_edge | (command_pending ? command_lines : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_pending <= 1'b0;
      command_lines   <= '0;
      edge_valid      <= 1'b0;
      edge_held_lines <= '0;
    end else begin
      command_pending <= trigger_command && !follower;
      command_lines   <= trigger_lines;
      edge_valid      <= !follower && edge_lines != '0;
      edge_held_lines <= edge_lines;
    end
  end

  always_ff @(posedge clk) begin
    edge_target <= now - 1'b1 + time_t'(trig_latency);
  end

  assign master_accept = edge_valid && !follower && down_room && !events_full;
  assign master_drop   = edge_valid && !follower && !(down_room && !events_full);

  // A follower that becomes master numbers on from its expected number, so the
  // chips below it see no gap. No edge is accepted in that cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      master_seq <= '0;
    end else if (!follower && follower_last) begin
      master_seq <= expected;
    end else if (master_accept) begin
      master_seq <= master_seq + 1'b1;
    end
  end

  // ===========================================================================
  // Event queue and DOWN transmit
  // ===========================================================================

  assign insert        = deliver || master_accept;
  assign insert_target = deliver ? up_field : edge_target;
  assign insert_lines  = deliver ? trigger_frame_lines : edge_held_lines;

  // A forwarded frame is pushed in a + 10 and a master frame in E + 3, two
  // cycles before their ready cycles.
  logic                      forward_stage;
  time_t                     forward_field;
  logic  [LinkWordWidth-1:0] forward_payload;
  logic  [LinkWordWidth-1:0] master_payload;

  always_comb begin
    master_payload = '0;
    master_payload[FrameTrigLinesLsb+:NumTriggers] = edge_held_lines;
    master_payload[FrameTrigSeqLsb+:LinkSeqWidth] = master_seq;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_stage  <= 1'b0;
      down_trig_push <= 1'b0;
    end else begin
      forward_stage  <= forward;
      down_trig_push <= forward_stage || master_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (forward) begin
      forward_field   <= up_field;
      forward_payload <= up_payload;
    end
    if (forward_stage) begin
      down_trig_field   <= forward_field;
      down_trig_payload <= forward_payload;
    end else if (master_accept) begin
      down_trig_field   <= edge_target;
      down_trig_payload <= master_payload;
    end
  end

  // ===========================================================================
  // BEACON cadence
  // ===========================================================================

  interval_t beacon_timer;
  logic      beacon_restart;
  logic      beacon_active;

  assign beacon_restart = beacon_interval_written || lock_enter;
  assign beacon_active = !follower || lock_enter || (state == LINK_LOCKED &&
                                                     state_next == LINK_LOCKED);
  assign down_beacon_push = beacon_active && beacon_interval != '0 &&
      (beacon_restart || beacon_timer == beacon_interval);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beacon_timer <= '0;
    end else if (beacon_restart || beacon_timer == beacon_interval) begin
      beacon_timer <= interval_t'(1);
    end else if (beacon_timer != '1) begin
      beacon_timer <= beacon_timer + 1'b1;
    end
  end

  // ===========================================================================
  // Sequence number of the DOWN port
  // ===========================================================================

  // Until a LOCKED follower forwards its first TRIGGER, its BEACONs announce
  // the number it expects. A master numbers its own triggers.
  logic follow_expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      follow_expected <= 1'b0;
      follower_last   <= 1'b0;
    end else begin
      follower_last <= follower;
      if (lock_enter) begin
        follow_expected <= 1'b1;
      end else if (forward || !follower) begin
        follow_expected <= 1'b0;
      end
    end
  end

  // The number of the aligning BEACON is loaded in the cycle of the lock, so
  // the first BEACON sent after it already carries that number.
  assign down_seq_load = (follower && (follow_expected || lock_enter)) ||
      (!follower && follower_last);
  assign master_next = follower_last ? expected : master_seq;
  assign down_seq_value = follower ? expected_now : master_next;

  assign sequence_number = follower ? expected : master_next;

  // ===========================================================================
  // Marks and stop
  // ===========================================================================

  logic mark_event;
  logic stop_event;

  assign mark_event = leave_locked || unlocked_drop || trigger_gap || beacon_gap || late_drop ||
      full_drop;
  assign stop_event = stop_enable && follower && state == LINK_LOCKED && loss_code != ERR_NONE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_broken <= 1'b0;
      align.stop  <= 1'b0;
    end else begin
      mark_broken <= mark_event;
      align.stop  <= stop_event;
    end
  end

  assign drops = 2'(unlocked_drop || late_drop || full_drop) + 2'(forward_full || master_drop);

  // ===========================================================================
  // Log lanes
  // ===========================================================================

  logic      [  NumLinkLanes-1:0] event_valid;
  err_code_e                      event_code     [NumLinkLanes];
  logic      [ErrDetailWidth-1:0] event_detail   [NumLinkLanes];
  logic      [ErrDetailWidth-1:0] trigger_detail;

  always_comb begin
    trigger_detail = '0;
    trigger_detail[LinkSeqWidth-1:0] = trigger_seq;
    trigger_detail[LinkSeqWidth+:NumTriggers] = trigger_frame_lines;
  end

  always_comb begin
    event_valid  = '0;
    event_code   = '{default: ERR_NONE};
    event_detail = '{default: '0};

    // UP receive
    if (crc_error_up) begin
      event_valid[LinkLaneUpRx]  = 1'b1;
      event_code[LinkLaneUpRx]   = ERR_LINK_CRC;
      event_detail[LinkLaneUpRx] = ErrDetailWidth'(PortUp);
    end else if (up_unexpected) begin
      event_valid[LinkLaneUpRx]  = 1'b1;
      event_code[LinkLaneUpRx]   = ERR_LINK_FRAME;
      event_detail[LinkLaneUpRx] = ErrDetailWidth'({PortUp, 4'b0, up_type});
    end else if (echo_error) begin
      event_valid[LinkLaneUpRx]  = 1'b1;
      event_code[LinkLaneUpRx]   = ERR_LINK_ECHO;
      event_detail[LinkLaneUpRx] = echo_error_detail;
    end

    // DOWN receive
    if (crc_error_down) begin
      event_valid[LinkLaneDownRx]  = 1'b1;
      event_code[LinkLaneDownRx]   = ERR_LINK_CRC;
      event_detail[LinkLaneDownRx] = ErrDetailWidth'(PortDown);
    end else if (down_unexpected) begin
      event_valid[LinkLaneDownRx]  = 1'b1;
      event_code[LinkLaneDownRx]   = ERR_LINK_FRAME;
      event_detail[LinkLaneDownRx] = ErrDetailWidth'({PortDown, 4'b0, down_type});
    end

    // lock
    if (loss_code != ERR_NONE) begin
      event_valid[LinkLaneLock] = 1'b1;
      event_code[LinkLaneLock]  = loss_code;
      if (loss_code == ERR_LINK_RTT) begin
        event_detail[LinkLaneLock] = echo_rtt;
      end else if (loss_code == ERR_LINK_BEACON) begin
        event_detail[LinkLaneLock] = up_offset;
      end
    end

    // trigger drops
    if (unlocked_drop || late_drop || full_drop) begin
      event_valid[LinkLaneDrop] = 1'b1;
      event_code[LinkLaneDrop] = unlocked_drop ? ERR_LINK_UNLOCKED :
          late_drop ? ERR_LINK_LATE : ERR_LINK_EVENT_FULL;
      event_detail[LinkLaneDrop] = trigger_detail;
    end

    // transmit
    if (forward_full) begin
      event_valid[LinkLaneTx]                    = 1'b1;
      event_code[LinkLaneTx]                     = ERR_LINK_TX_FULL;
      event_detail[LinkLaneTx]                   = trigger_detail;
      event_detail[LinkLaneTx][ErrDetailWidth-1] = 1'b1;
    end else if (master_drop) begin
      event_valid[LinkLaneTx] = 1'b1;
      event_code[LinkLaneTx] = ERR_LINK_TX_FULL;
      event_detail[LinkLaneTx][LinkSeqWidth+:NumTriggers] = edge_held_lines;
    end

    // gaps
    if (trigger_gap) begin
      event_valid[LinkLaneGap]  = 1'b1;
      event_code[LinkLaneGap]   = ERR_LINK_GAP;
      event_detail[LinkLaneGap] = {trigger_seq, expected_now};
    end else if (beacon_gap) begin
      event_valid[LinkLaneGap]  = 1'b1;
      event_code[LinkLaneGap]   = ERR_LINK_GAP;
      event_detail[LinkLaneGap] = {beacon_seq, expected};
    end

    // stop
    if (stop_event) begin
      event_valid[LinkLaneStop] = 1'b1;
      event_code[LinkLaneStop]  = ERR_LINK_STOP;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_valid  <= '0;
      lane_code   <= '{default: ERR_NONE};
      lane_detail <= '{default: '0};
    end else begin
      lane_valid  <= event_valid;
      lane_code   <= event_code;
      lane_detail <= event_detail;
    end
  end

endmodule
