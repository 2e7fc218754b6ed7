// =============================================================================
// kq_link.sv : chip link unit
// =============================================================================

module kq_link
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // UP port
    output logic [     LinkWordWidth-1:0] link_up_tx_o,
    input  logic [     LinkWordWidth-1:0] link_up_rx_i,
    input  logic                          link_up_rx_valid_i,
    input  logic [LinkRxLatencyWidth-1:0] link_up_rx_latency_i,

    // DOWN port
    output logic [     LinkWordWidth-1:0] link_down_tx_o,
    input  logic [     LinkWordWidth-1:0] link_down_rx_i,
    input  logic                          link_down_rx_valid_i,
    input  logic [LinkRxLatencyWidth-1:0] link_down_rx_latency_i,

    input time_t now,

    kq_reg_if.slave      regs,
    kq_align_if.link     align,
    kq_link_trig_if.link trig,
    kq_err_if.source     err  [NumLinkLanes]
);

  typedef logic [LinkWordWidth-1:0] word_t;
  typedef logic [LinkRxLatencyWidth-1:0] latency_t;
  typedef logic [LinkDelayWidth-1:0] delay_t;

  // r_up of a frame is rx_latency of cycle a + 1, taken in a + L_LINK_CHECK - 1
  localparam int LatencyDelay = LLinkCheck - 2;
  localparam int NetWidth = LinkDelayWidth + 2;

  // ===========================================================================
  // Ports
  // ===========================================================================

  logic                            up_rx_valid;
  latency_t                        up_rx_latency;
  logic                            up_rx_frame;
  logic                            up_rx_crc_error;
  frame_type_e                     up_rx_type;
  time_t                           up_rx_field;
  word_t                           up_rx_payload;
  time_t                           up_rx_arrival;
  logic        [LinkHoldWidth-1:0] up_rx_echo_count;
  logic                            up_trig_full;
  logic                            echo_push;
  logic        [ LinkSeqWidth-1:0] echo_seq;

  logic                            down_rx_valid;
  latency_t                        down_rx_latency;
  logic                            down_rx_frame;
  logic                            down_rx_crc_error;
  frame_type_e                     down_rx_type;
  time_t                           down_rx_field;
  word_t                           down_rx_payload;
  time_t                           down_rx_arrival;
  logic        [LinkHoldWidth-1:0] down_rx_echo_count;
  logic                            down_trig_full;
  logic                            down_trig_push;
  time_t                           down_trig_field;
  word_t                           down_trig_payload;
  logic                            down_beacon_push;
  logic                            down_beacon_drop;
  logic                            up_echo_drop;
  logic                            down_seq_load;
  logic        [ LinkSeqWidth-1:0] down_seq_value;

  kq_link_port u_up_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .rx_word_i    (link_up_rx_i),
      .rx_valid_i   (link_up_rx_valid_i),
      .rx_latency_i (link_up_rx_latency_i),
      .tx_word_o    (link_up_tx_o),
      .now          (now),
      .respond_echo (1'b0),
      .rx_valid     (up_rx_valid),
      .rx_latency   (up_rx_latency),
      .rx_frame     (up_rx_frame),
      .rx_crc_error (up_rx_crc_error),
      .rx_type      (up_rx_type),
      .rx_field     (up_rx_field),
      .rx_payload   (up_rx_payload),
      .rx_arrival   (up_rx_arrival),
      .rx_echo_count(up_rx_echo_count),
      .trig_push    (1'b0),
      .trig_field   ('0),
      .trig_payload ('0),
      .trig_full    (up_trig_full),
      .beacon_push  (1'b0),
      .beacon_drop  (1'b0),
      .seq_load     (1'b0),
      .seq_value    ('0),
      .echo_push    (echo_push),
      .echo_drop    (up_echo_drop),
      .echo_seq     (echo_seq)
  );

  kq_link_port u_down_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .rx_word_i    (link_down_rx_i),
      .rx_valid_i   (link_down_rx_valid_i),
      .rx_latency_i (link_down_rx_latency_i),
      .tx_word_o    (link_down_tx_o),
      .now          (now),
      .respond_echo (1'b1),
      .rx_valid     (down_rx_valid),
      .rx_latency   (down_rx_latency),
      .rx_frame     (down_rx_frame),
      .rx_crc_error (down_rx_crc_error),
      .rx_type      (down_rx_type),
      .rx_field     (down_rx_field),
      .rx_payload   (down_rx_payload),
      .rx_arrival   (down_rx_arrival),
      .rx_echo_count(down_rx_echo_count),
      .trig_push    (down_trig_push),
      .trig_field   (down_trig_field),
      .trig_payload (down_trig_payload),
      .trig_full    (down_trig_full),
      .beacon_push  (down_beacon_push),
      .beacon_drop  (down_beacon_drop),
      .seq_load     (down_seq_load),
      .seq_value    (down_seq_value),
      .echo_push    (1'b0),
      .echo_drop    (1'b0),
      .echo_seq     ('0)
  );

  // ===========================================================================
  // UP receive latency at arrival
  // ===========================================================================

  latency_t latency_line[LatencyDelay];

  always_ff @(posedge clk) begin
    latency_line[0] <= up_rx_latency;
    for (int k = 1; k < LatencyDelay; k++) begin
      latency_line[k] <= latency_line[k-1];
    end
  end

  // ===========================================================================
  // Receive stage, cycle a + 7 into the event cycle a + 8
  // ===========================================================================

  delay_t delay;
  delay_t delay_rtt;
  latency_t delay_r_up;
  latency_t delay_r_down;
  logic odd;

  // D + L_LINK_LOAD + 1 is kept ready, so the load time is one add.
  time_t load_offset;

  always_ff @(posedge clk) begin
    load_offset <= time_t'(delay) + time_t'(unsigned'(LLinkLoad + 1));
  end

  time_t                      beacon_offset;
  time_t                      trigger_margin;
  logic signed [NetWidth-1:0] reply_net;
  latency_t                   reply_r_down;

  // T - t_a is taken against the time base of cycle a + 7, so a TRIGGER that
  // arrived before an alignment load is judged on the loaded time base. The
  // sign of T - t_a - L_LINK_DELIVER is the late flag.
  assign beacon_offset = up_rx_arrival - up_rx_field - time_t'(delay);
  assign trigger_margin = up_rx_field - now - time_t'(unsigned'(LLinkDeliver - (LLinkCheck - 1)));
  assign reply_r_down = up_rx_field[FrameEchoLatencyLsb+:LinkRxLatencyWidth];
  assign reply_net = NetWidth'(up_rx_echo_count) - NetWidth'(up_rx_payload) -
      NetWidth'(latency_line[LatencyDelay-1]) - NetWidth'(reply_r_down);

  // The lock and the echo requester also look one cycle ahead at these.
  logic   up_reply_next;
  logic   up_on_time_next;
  logic   up_count_saturated_next;
  logic   up_hold_saturated_next;
  delay_t up_rtt_next;

  assign up_reply_next           = up_rx_frame && up_rx_type == FRAME_ECHO_RSP;
  assign up_on_time_next         = beacon_offset == '0;
  assign up_count_saturated_next = up_rx_echo_count == '1;
  assign up_hold_saturated_next  = up_rx_payload == '1;
  assign up_rtt_next             = up_rx_echo_count - up_rx_payload;

  logic                       up_valid;
  logic                       down_valid;
  logic                       up_crc_error;
  logic                       up_frame;
  logic        [         3:0] up_type;
  time_t                      up_field;
  word_t                      up_payload;
  logic                       up_on_time;
  word_t                      up_offset;
  time_t                      up_load_time;
  logic                       up_late;
  logic                       up_count_saturated;
  logic                       up_hold_saturated;
  delay_t                     up_rtt;
  logic signed [NetWidth-1:0] up_net;
  latency_t                   up_r_up;
  latency_t                   up_r_down;
  logic                       down_crc_error;
  logic                       down_frame;
  logic        [         3:0] down_type;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up_valid       <= 1'b0;
      down_valid     <= 1'b0;
      up_crc_error   <= 1'b0;
      up_frame       <= 1'b0;
      down_crc_error <= 1'b0;
      down_frame     <= 1'b0;
    end else begin
      up_valid       <= up_rx_valid;
      down_valid     <= down_rx_valid;
      up_crc_error   <= up_rx_crc_error;
      up_frame       <= up_rx_frame;
      down_crc_error <= down_rx_crc_error;
      down_frame     <= down_rx_frame;
    end
  end

  always_ff @(posedge clk) begin
    up_type            <= up_rx_type;
    up_field           <= up_rx_field;
    up_payload         <= up_rx_payload;
    up_on_time         <= up_on_time_next;
    up_offset          <= beacon_offset[LinkWordWidth-1:0];
    up_load_time       <= up_rx_field + load_offset;
    up_late            <= trigger_margin[TimeWidth-1];
    up_count_saturated <= up_count_saturated_next;
    up_hold_saturated  <= up_hold_saturated_next;
    up_rtt             <= up_rtt_next;
    up_net             <= reply_net;
    up_r_up            <= latency_line[LatencyDelay-1];
    up_r_down          <= reply_r_down;
    down_type          <= down_rx_type;
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic                                        follower;
  logic                                        stop_enable;
  logic signed [            LinkTrimWidth-1:0] trim;
  logic        [LinkTrigLatencyValueWidth-1:0] trig_latency;
  logic        [   LinkIntervalValueWidth-1:0] beacon_interval;
  logic        [   LinkIntervalValueWidth-1:0] beacon_timeout;
  logic        [   LinkIntervalValueWidth-1:0] echo_interval;
  logic        [  LinkEchoCountValueWidth-1:0] echo_count;
  logic                                        restart;
  logic                                        trigger_command;
  logic        [              NumTriggers-1:0] trigger_lines;
  logic                                        beacon_interval_written;
  logic                                        echo_interval_written;
  logic                                        follower_next;
  logic                                        restart_next;
  logic        [   LinkIntervalValueWidth-1:0] beacon_timeout_next;
  link_state_e                                 state;
  logic        [    LinkStatusEventsWidth-1:0] events_count;
  logic        [             LinkSeqWidth-1:0] sequence_number;
  logic                                        crc_error_up;
  logic                                        crc_error_down;
  logic        [                          1:0] drops;

  kq_link_regs u_regs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs                   (regs),
      .follower               (follower),
      .stop_enable            (stop_enable),
      .trim                   (trim),
      .trig_latency           (trig_latency),
      .beacon_interval        (beacon_interval),
      .beacon_timeout         (beacon_timeout),
      .echo_interval          (echo_interval),
      .echo_count             (echo_count),
      .restart                (restart),
      .trigger                (trigger_command),
      .trigger_lines          (trigger_lines),
      .beacon_interval_written(beacon_interval_written),
      .echo_interval_written  (echo_interval_written),
      .follower_next          (follower_next),
      .restart_next           (restart_next),
      .beacon_timeout_next    (beacon_timeout_next),
      .state                  (state),
      .odd                    (odd),
      .up_valid               (up_valid),
      .down_valid             (down_valid),
      .events                 (events_count),
      .sequence_number        (sequence_number),
      .delay                  (delay),
      .delay_rtt              (delay_rtt),
      .delay_r_up             (delay_r_up),
      .delay_r_down           (delay_r_down),
      .crc_error_up           (crc_error_up),
      .crc_error_down         (crc_error_down),
      .drops                  (drops)
  );

  // ===========================================================================
  // Echo requester
  // ===========================================================================

  logic                      echo_reply;
  logic                      echo_active;
  logic                      echo_cadence_restart;
  logic                      echo_measuring;
  logic                      echo_restart;
  logic                      echo_clear;
  logic                      echo_take;
  logic                      echo_differ;
  logic                      echo_differ_next;
  logic                      echo_error;
  logic [ErrDetailWidth-1:0] echo_error_detail;

  kq_link_echo u_echo (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .active                    (echo_active),
      .cadence_restart           (echo_cadence_restart),
      .interval                  (echo_interval),
      .push                      (echo_push),
      .push_seq                  (echo_seq),
      .reply                     (echo_reply),
      .reply_seq                 (up_field[FrameEchoSeqLsb+:LinkSeqWidth]),
      .reply_count_saturated     (up_count_saturated),
      .reply_hold_saturated      (up_hold_saturated),
      .reply_rtt                 (up_rtt),
      .reply_net                 (up_net),
      .reply_r_up                (up_r_up),
      .reply_r_down              (up_r_down),
      .reply_next                (up_reply_next),
      .reply_seq_next            (up_rx_field[FrameEchoSeqLsb+:LinkSeqWidth]),
      .reply_count_saturated_next(up_count_saturated_next),
      .reply_hold_saturated_next (up_hold_saturated_next),
      .reply_rtt_next            (up_rtt_next),
      .reply_net_next            (reply_net),
      .reply_r_up_next           (latency_line[LatencyDelay-1]),
      .reply_r_down_next         (reply_r_down),
      .differ_next               (echo_differ_next),
      .measuring                 (echo_measuring),
      .restart                   (echo_restart),
      .clear_count               (echo_clear),
      .count_target              (echo_count),
      .trim                      (trim),
      .take                      (echo_take),
      .differ                    (echo_differ),
      .delay                     (delay),
      .delay_rtt                 (delay_rtt),
      .delay_r_up                (delay_r_up),
      .delay_r_down              (delay_r_down),
      .odd                       (odd),
      .error                     (echo_error),
      .error_detail              (echo_error_detail)
  );

  // ===========================================================================
  // Event queue
  // ===========================================================================

  logic                    events_full;
  logic                    events_empty;
  logic                    insert;
  time_t                   insert_target;
  logic  [NumTriggers-1:0] insert_lines;

  kq_link_events u_events (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .insert       (insert),
      .insert_target(insert_target),
      .insert_lines (insert_lines),
      .full         (events_full),
      .empty        (events_empty),
      .count        (events_count),
      .fire         (trig.fire)
  );

  // ===========================================================================
  // States, triggers and log lanes
  // ===========================================================================

  logic      [  NumLinkLanes-1:0] lane_valid;
  err_code_e                      lane_code  [NumLinkLanes];
  logic      [ErrDetailWidth-1:0] lane_detail[NumLinkLanes];

  kq_link_lock u_lock (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .now                    (now),
      .follower               (follower),
      .stop_enable            (stop_enable),
      .trig_latency           (trig_latency),
      .beacon_interval        (beacon_interval),
      .beacon_timeout         (beacon_timeout),
      .restart                (restart),
      .trigger_command        (trigger_command),
      .trigger_lines          (trigger_lines),
      .beacon_interval_written(beacon_interval_written),
      .echo_interval_written  (echo_interval_written),
      .follower_next          (follower_next),
      .restart_next           (restart_next),
      .beacon_timeout_next    (beacon_timeout_next),
      .up_valid               (up_valid),
      .up_crc_error           (up_crc_error),
      .up_frame               (up_frame),
      .up_type                (up_type),
      .up_field               (up_field),
      .up_payload             (up_payload),
      .up_on_time             (up_on_time),
      .up_offset              (up_offset),
      .up_load_time           (up_load_time),
      .up_late                (up_late),
      .up_valid_next          (up_rx_valid),
      .up_frame_next          (up_rx_frame),
      .up_type_next           (up_rx_type),
      .up_on_time_next        (up_on_time_next),
      .down_crc_error         (down_crc_error),
      .down_frame             (down_frame),
      .down_type              (down_type),
      .echo_take              (echo_take),
      .echo_differ            (echo_differ),
      .echo_error             (echo_error),
      .echo_error_detail      (echo_error_detail),
      .echo_rtt               (up_rtt),
      .echo_differ_next       (echo_differ_next),
      .echo_reply             (echo_reply),
      .echo_active            (echo_active),
      .echo_cadence_restart   (echo_cadence_restart),
      .echo_measuring         (echo_measuring),
      .echo_restart           (echo_restart),
      .echo_clear             (echo_clear),
      .events_full            (events_full),
      .events_empty           (events_empty),
      .insert                 (insert),
      .insert_target          (insert_target),
      .insert_lines           (insert_lines),
      .down_trig_full         (down_trig_full),
      .down_tx_word           (link_down_tx_o),
      .down_trig_push         (down_trig_push),
      .down_trig_field        (down_trig_field),
      .down_trig_payload      (down_trig_payload),
      .down_beacon_push       (down_beacon_push),
      .down_beacon_drop       (down_beacon_drop),
      .down_seq_load          (down_seq_load),
      .down_seq_value         (down_seq_value),
      .up_echo_drop           (up_echo_drop),
      .align                  (align),
      .pin_edge               (trig.pin_edge),
      .mark_broken            (trig.mark_broken),
      .state                  (state),
      .sequence_number        (sequence_number),
      .crc_error_up           (crc_error_up),
      .crc_error_down         (crc_error_down),
      .drops                  (drops),
      .lane_valid             (lane_valid),
      .lane_code              (lane_code),
      .lane_detail            (lane_detail)
  );

  // The DOWN port reports only the type of a frame to the core, and the UP
  // port never sends a TRIGGER.
  logic unused_signals;
  assign unused_signals = ^{
    up_trig_full,
    down_rx_latency,
    down_rx_field,
    down_rx_payload,
    down_rx_arrival,
    down_rx_echo_count
  };

  for (genvar k = 0; k < NumLinkLanes; k++) begin : g_lane
    assign err[k].valid  = lane_valid[k];
    assign err[k].code   = lane_code[k];
    assign err[k].detail = lane_detail[k];
  end

endmodule
