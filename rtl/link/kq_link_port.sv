// =============================================================================
// kq_link_port.sv : one chip link port, receiver and transmitter
// =============================================================================

module kq_link_port
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [     LinkWordWidth-1:0] rx_word_i,
    input  logic                          rx_valid_i,
    input  logic [LinkRxLatencyWidth-1:0] rx_latency_i,
    output logic [     LinkWordWidth-1:0] tx_word_o,

    input time_t now,
    input logic  respond_echo,

    output logic                                 rx_valid,
    output logic        [LinkRxLatencyWidth-1:0] rx_latency,
    output logic                                 rx_frame,
    output logic                                 rx_crc_error,
    output frame_type_e                          rx_type,
    output logic        [                  47:0] rx_field,
    output logic        [                  15:0] rx_payload,
    output time_t                                rx_arrival,
    output logic        [     LinkHoldWidth-1:0] rx_echo_count,

    input  logic        trig_push,
    input  logic [47:0] trig_field,
    input  logic [15:0] trig_payload,
    output logic        trig_full,

    input logic                    beacon_push,
    input logic                    beacon_drop,
    input logic                    seq_load,
    input logic [LinkSeqWidth-1:0] seq_value,

    input logic                    echo_push,
    input logic                    echo_drop,
    input logic [LinkSeqWidth-1:0] echo_seq
);

  // Cycles from the report of a request to the push of its reply
  localparam int ReplyDelay = LLinkEcho - LLinkPortTx - (LLinkCheck - 1);

  if (LLinkCheck - 1 != LinkFrameWords + 1) begin : g_check_latency
    $error(
        "kq_link_port: the receiver reports a frame %0d cycles after its start word",
        LinkFrameWords + 1
    );
  end
  if (ReplyDelay < 1) begin : g_reply_latency
    $error("kq_link_port: LLinkEcho %0d is too short for the receiver", LLinkEcho);
  end

  // ===========================================================================
  // Receiver
  // ===========================================================================

  logic echo_start;

  // The frame start marks the word boundaries for the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic tx_start;
  /* verilator lint_on UNUSEDSIGNAL */

  kq_link_rx u_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .rx_word_i    (rx_word_i),
      .rx_valid_i   (rx_valid_i),
      .rx_latency_i (rx_latency_i),
      .now          (now),
      .echo_start   (echo_start),
      .rx_valid     (rx_valid),
      .rx_latency   (rx_latency),
      .rx_frame     (rx_frame),
      .rx_crc_error (rx_crc_error),
      .rx_type      (rx_type),
      .rx_field     (rx_field),
      .rx_payload   (rx_payload),
      .rx_arrival   (rx_arrival),
      .rx_echo_count(rx_echo_count)
  );

  // ===========================================================================
  // Echo responder
  // ===========================================================================

  logic [  ReplyDelay-1:0] reply_delay;
  logic [LinkSeqWidth-1:0] reply_seq_delay[ReplyDelay];
  logic                    reply_push;
  logic [LinkSeqWidth-1:0] reply_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reply_delay <= '0;
    end else begin
      reply_delay[0] <= respond_echo && rx_frame && rx_type == FRAME_ECHO_REQ;
      for (int i = 1; i < ReplyDelay; i++) begin
        reply_delay[i] <= reply_delay[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    reply_seq_delay[0] <= rx_field[FrameEchoSeqLsb+:LinkSeqWidth];
    for (int i = 1; i < ReplyDelay; i++) begin
      reply_seq_delay[i] <= reply_seq_delay[i-1];
    end
  end

  assign reply_push = reply_delay[ReplyDelay-1];
  assign reply_seq  = reply_seq_delay[ReplyDelay-1];

  // ===========================================================================
  // Transmitter
  // ===========================================================================

  kq_link_tx u_tx (
      .clk         (clk),
      .rst_n       (rst_n),
      .tx_word_o   (tx_word_o),
      .tx_start    (tx_start),
      .echo_start  (echo_start),
      .now         (now),
      .rx_latency  (rx_latency),
      .trig_push   (trig_push),
      .trig_field  (trig_field),
      .trig_payload(trig_payload),
      .trig_full   (trig_full),
      .beacon_push (beacon_push),
      .beacon_drop (beacon_drop),
      .seq_load    (seq_load),
      .seq_value   (seq_value),
      .echo_push   (echo_push),
      .echo_drop   (echo_drop),
      .echo_seq    (echo_seq),
      .reply_push  (reply_push),
      .reply_seq   (reply_seq)
  );

endmodule
