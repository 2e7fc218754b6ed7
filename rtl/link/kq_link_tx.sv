// =============================================================================
// kq_link_tx.sv : link transmitter, frame queues and slot order
// =============================================================================

module kq_link_tx
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic  [     LinkWordWidth-1:0] tx_word_o,
    output logic                           tx_start,
    output logic                           echo_start,
    input  time_t                          now,
    input  logic  [LinkRxLatencyWidth-1:0] rx_latency,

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
    input logic [LinkSeqWidth-1:0] echo_seq,

    input logic                    reply_push,
    input logic [LinkSeqWidth-1:0] reply_seq
);

  localparam int FieldWidth = 3 * LinkWordWidth;
  localparam int EntryWidth = FieldWidth + LinkWordWidth;
  localparam int PositionWidth = $clog2(LinkFrameWords);
  localparam logic [PositionWidth-1:0] LastWord = PositionWidth'(LinkFrameWords - 1);
  localparam logic [LinkHoldWidth-1:0] HoldMax = '1;

  // A reply is pushed LLinkPortTx cycles before its ready cycle, and its hold
  // counts from the arrival of the request.
  localparam logic [LinkHoldWidth-1:0] HoldAtPush = LinkHoldWidth'(LLinkEcho - LLinkPortTx + 1);

  typedef enum logic [2:0] {
    SEND_NONE,
    SEND_TRIGGER,
    SEND_REPLY,
    SEND_REQUEST,
    SEND_BEACON
  } send_e;

  // The push flop and the slot decision are the two cycles of LLinkPortTx.
  if (LLinkPortTx != 2) begin : g_port_tx_check
    $error("kq_link_tx: the transmit pipeline is two cycles, LLinkPortTx is %0d", LLinkPortTx);
  end

  // ===========================================================================
  // Trigger queue
  // ===========================================================================

  logic                  trig_pop;
  logic [EntryWidth-1:0] trig_head;
  logic                  trig_empty;

  /* verilator lint_off PINCONNECTEMPTY */
  kq_fifo #(
      .Width(EntryWidth),
      .Depth(LinkTrigQueueDepth)
  ) u_trig_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (trig_push),
      .push_data({trig_field, trig_payload}),
      .full     (trig_full),
      .pop      (trig_pop),
      .pop_data (trig_head),
      .empty    (trig_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Pending slots
  // ===========================================================================

  logic                      beacon_pending;
  logic                      beacon_ready;
  logic                      request_pending;
  logic                      request_ready;
  logic  [ LinkSeqWidth-1:0] request_seq;
  logic                      reply_pending;
  logic  [ LinkSeqWidth-1:0] reply_seq_held;
  logic  [LinkHoldWidth-1:0] reply_hold;
  send_e                     choice;

  // A drop comes in the cycle before the role or state change, because a
  // frame chosen in that cycle would start in the cycle of the change. It
  // also takes the push of its own cycle.
  assign beacon_ready  = beacon_pending && !beacon_drop;
  assign request_ready = request_pending && !echo_drop;

  // A push in the cycle of a start keeps the slot full with the new frame.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beacon_pending  <= 1'b0;
      request_pending <= 1'b0;
      reply_pending   <= 1'b0;
    end else begin
      beacon_pending  <= !beacon_drop && (beacon_push || (beacon_pending && choice != SEND_BEACON));
      request_pending <= !echo_drop && (echo_push || (request_pending && choice != SEND_REQUEST));
      reply_pending   <= reply_push || (reply_pending && choice != SEND_REPLY);
    end
  end

  always_ff @(posedge clk) begin
    if (echo_push) begin
      request_seq <= echo_seq;
    end
    if (reply_push) begin
      reply_seq_held <= reply_seq;
      reply_hold     <= HoldAtPush;
    end else if (reply_hold != HoldMax) begin
      reply_hold <= reply_hold + 1'b1;
    end
  end

  // ===========================================================================
  // Slot decision
  // ===========================================================================

  logic busy;
  logic last_trigger;
  logic slot_ready;

  assign slot_ready = reply_pending || request_ready || beacon_ready;

  always_comb begin
    choice = SEND_NONE;
    if (!busy) begin
      if (slot_ready && (last_trigger || trig_empty)) begin
        if (reply_pending) begin
          choice = SEND_REPLY;
        end else if (request_ready) begin
          choice = SEND_REQUEST;
        end else begin
          choice = SEND_BEACON;
        end
      end else if (!trig_empty) begin
        choice = SEND_TRIGGER;
      end
    end
  end

  assign trig_pop = choice == SEND_TRIGGER;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_trigger <= 1'b0;
    end else if (choice != SEND_NONE) begin
      last_trigger <= choice == SEND_TRIGGER;
    end
  end

  // ===========================================================================
  // Sequence number
  // ===========================================================================

  logic [LinkSeqWidth-1:0] next_seq;

  // A TRIGGER leaving in the cycle of a load wins, because its number is
  // already on the line.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_seq <= '0;
    end else if (trig_pop) begin
      next_seq <= trig_head[FrameTrigSeqLsb+:LinkSeqWidth] + 1'b1;
    end else if (seq_load) begin
      next_seq <= seq_value;
    end
  end

  // ===========================================================================
  // Frame words
  // ===========================================================================

  send_e                           sending;
  logic        [PositionWidth-1:0] position;
  logic        [   FieldWidth-1:0] field;
  logic        [LinkWordWidth-1:0] payload;
  logic        [LinkWordWidth-1:0] crc;
  logic        [LinkWordWidth-1:0] crc_base;
  logic        [LinkWordWidth-1:0] crc_next;
  logic        [LinkWordWidth-1:0] word_next;
  frame_type_e                     start_type;

  assign busy = position != '0;

  always_comb begin
    case (choice)
      SEND_TRIGGER: start_type = FRAME_TRIGGER;
      SEND_REPLY:   start_type = FRAME_ECHO_RSP;
      SEND_REQUEST: start_type = FRAME_ECHO_REQ;
      default:      start_type = FRAME_BEACON;
    endcase
  end

  // The BEACON field is the time base of its start cycle, so its first field
  // word comes straight from now.
  always_comb begin
    word_next = LinkIdleWord;
    if (choice != SEND_NONE) begin
      word_next = {LinkStartMark, start_type};
    end else begin
      case (position)
        PositionWidth'(1): word_next = (sending == SEND_BEACON) ? now[47:32] : field[47:32];
        PositionWidth'(2): word_next = field[31:16];
        PositionWidth'(3): word_next = field[15:0];
        PositionWidth'(4): word_next = payload;
        LastWord:          word_next = crc;
        default:           word_next = LinkIdleWord;
      endcase
    end
  end

  assign crc_base = (choice != SEND_NONE) ? LinkCrcInit : crc;

  kq_link_crc u_crc (
      .crc_i (crc_base),
      .word_i(word_next),
      .crc_o (crc_next)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position   <= '0;
      sending    <= SEND_NONE;
      tx_word_o  <= LinkIdleWord;
      tx_start   <= 1'b0;
      echo_start <= 1'b0;
    end else begin
      if (choice != SEND_NONE) begin
        position <= PositionWidth'(1);
        sending  <= choice;
      end else if (busy) begin
        position <= (position == LastWord) ? '0 : position + 1'b1;
      end
      tx_word_o  <= word_next;
      tx_start   <= choice != SEND_NONE;
      echo_start <= choice == SEND_REQUEST;
    end
  end

  // The BEACON stamp and sequence number are taken in the start cycle, and
  // the reply latency one cycle later from the registered receive latency,
  // which then holds the value of the start cycle.
  always_ff @(posedge clk) begin
    if (choice != SEND_NONE || busy) begin
      crc <= crc_next;
    end
    case (choice)
      SEND_TRIGGER: begin
        field   <= trig_head[LinkWordWidth+:FieldWidth];
        payload <= trig_head[LinkWordWidth-1:0];
      end
      SEND_REPLY: begin
        field   <= FieldWidth'(reply_seq_held) << FrameEchoSeqLsb;
        payload <= (reply_hold == HoldMax) ? HoldMax : reply_hold + 1'b1;
      end
      SEND_REQUEST: begin
        field   <= FieldWidth'(request_seq) << FrameEchoSeqLsb;
        payload <= '0;
      end
      SEND_BEACON: begin
        field   <= '0;
        payload <= '0;
      end
      default: begin
        if (position == PositionWidth'(1) && sending == SEND_BEACON) begin
          field   <= now;
          payload <= LinkWordWidth'(next_seq) << FrameBeaconSeqLsb;
        end
        if (position == PositionWidth'(2) && sending == SEND_REPLY) begin
          field[FrameEchoLatencyLsb+:LinkRxLatencyWidth] <= rx_latency;
        end
      end
    endcase
  end

endmodule
