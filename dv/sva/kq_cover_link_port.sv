// =============================================================================
// kq_cover_link_port.sv : receive faults and slot order of a link port
// =============================================================================

module kq_cover_link_port
  import kq_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     rx_frame,
    input logic                     rx_crc_error,
    input logic [LinkHoldWidth-1:0] rx_echo_count,
    input logic                     rx_in_frame,
    input logic                     rx_valid,
    input logic                     trig_full,
    input logic                     reply_push,
    input logic                     reply_pending,
    input logic                     last_trigger,
    input logic                     trig_empty,
    input logic                     slot_start,
    input logic                     beacon_start,
    input logic                     beacon_drop,
    input logic                     beacon_pending,
    input logic                     echo_drop,
    input logic                     request_pending
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Receiver
  // ===========================================================================

  c_crc_error :
  cover property (rx_crc_error);

  c_frame_cut :
  cover property (rx_in_frame && !rx_valid);

  c_echo_count_saturated :
  cover property (rx_frame && rx_echo_count == '1);

  // ===========================================================================
  // Transmitter
  // ===========================================================================

  c_trigger_queue_full :
  cover property (trig_full);

  c_slot_before_trigger :
  cover property (slot_start && last_trigger && !trig_empty);

  c_beacon_after_trigger :
  cover property (beacon_start && last_trigger);

  c_reply_replaced :
  cover property (reply_push && reply_pending);

  c_beacon_dropped :
  cover property (beacon_drop && beacon_pending);

  c_request_dropped :
  cover property (echo_drop && request_pending);

endmodule

bind kq_link_port kq_cover_link_port u_kq_cover_link_port (
    .clk(clk),
    .rst_n(rst_n),
    .rx_frame(rx_frame),
    .rx_crc_error(rx_crc_error),
    .rx_echo_count(rx_echo_count),
    .rx_in_frame(u_rx.in_frame),
    .rx_valid(u_rx.rx_valid),
    .trig_full(trig_full),
    .reply_push(reply_push),
    .reply_pending(u_tx.reply_pending),
    .last_trigger(u_tx.last_trigger),
    .trig_empty(u_tx.trig_empty),
    .slot_start(!u_tx.busy && u_tx.slot_ready && !u_tx.trig_pop),
    .beacon_start (!u_tx.busy && u_tx.beacon_ready && !u_tx.reply_pending &&
                   !u_tx.request_ready && !u_tx.trig_pop),
    .beacon_drop(beacon_drop),
    .beacon_pending(u_tx.beacon_pending),
    .echo_drop(echo_drop),
    .request_pending(u_tx.request_pending)
);
