// =============================================================================
// kq_link_port_chk.sv : bound assertions for kq_link_port
// =============================================================================

module kq_link_port_chk
  import kq_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic        [LinkWordWidth-1:0] tx_word_o,
    input logic                            tx_start,
    input time_t                           now,
    input logic                            respond_echo,
    input logic                            rx_frame,
    input logic                            rx_crc_error,
    input frame_type_e                     rx_type,
    input logic                            trig_push,
    input logic                            trig_full,
    input logic                            beacon_push,
    input logic                            beacon_drop,
    input logic                            echo_push,
    input logic                            echo_drop
);

  localparam int PositionWidth = $clog2(LinkFrameWords);
  localparam logic [PositionWidth-1:0] LastWord = PositionWidth'(LinkFrameWords - 1);
  localparam int CountWidth = $clog2(LinkTrigQueueDepth + 1);
  localparam int AgeWidth = 32;
  localparam int ServiceCycles = 2 * LinkFrameWords;
  localparam int ReplyLead = LLinkEcho - LLinkCheck;
  localparam int NumSlots = 3;
  localparam int SlotReply = 0;
  localparam int SlotRequest = 1;
  localparam int SlotBeacon = 2;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Frame on the line
  // ===========================================================================

  logic        [  PositionWidth-1:0] position;
  logic                              in_frame;
  logic        [  LinkWordWidth-1:0] crc;
  logic        [  LinkWordWidth-1:0] crc_base;
  logic        [  LinkWordWidth-1:0] crc_next;
  frame_type_e                       start_type;
  frame_type_e                       frame_type;
  time_t                             stamp;
  logic        [3*LinkWordWidth-1:0] stamp_words;

  assign in_frame   = position != '0;
  assign start_type = frame_type_e'(tx_word_o[3:0]);
  assign crc_base   = tx_start ? LinkCrcInit : crc;

  kq_link_crc u_crc (
      .crc_i (crc_base),
      .word_i(tx_word_o),
      .crc_o (crc_next)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position <= '0;
    end else if (tx_start) begin
      position <= PositionWidth'(1);
    end else if (in_frame) begin
      position <= (position == LastWord) ? '0 : position + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    crc <= crc_next;
    if (tx_start) begin
      frame_type <= start_type;
      stamp      <= now;
    end
  end

  assign stamp_words = stamp;

  a_start_word :
  assert property (tx_start |-> tx_word_o[LinkWordWidth-1:4] == LinkStartMark &&
      start_type inside {FRAME_BEACON, FRAME_ECHO_REQ, FRAME_ECHO_RSP, FRAME_TRIGGER})
  else $error("kq_link_port_chk: start word %h", tx_word_o);

  a_frame_whole :
  assert property (in_frame |-> !tx_start)
  else $error("kq_link_port_chk: frame started inside a frame");

  a_idle_word :
  assert property (!in_frame && !tx_start |-> tx_word_o == LinkIdleWord)
  else $error("kq_link_port_chk: word %h outside a frame", tx_word_o);

  a_frame_crc :
  assert property (position == LastWord |-> tx_word_o == crc)
  else $error("kq_link_port_chk: CRC word %h, expected %h", tx_word_o, crc);

  a_beacon_stamp :
  assert property (in_frame && position != LastWord && position != LastWord - 1'b1 &&
      frame_type == FRAME_BEACON |->
      tx_word_o == stamp_words[(LinkFrameWords-3-int'(position))*LinkWordWidth+:LinkWordWidth])
  else $error("kq_link_port_chk: BEACON field word %h differs from the time base", tx_word_o);

  // ===========================================================================
  // Requests and reports
  // ===========================================================================

  a_push_full :
  assert property (trig_push |-> !trig_full)
  else $error("kq_link_port_chk: TRIGGER pushed while the queue is full");

  a_report_once :
  assert property (!(rx_frame && rx_crc_error))
  else $error("kq_link_port_chk: frame reported good and bad");

  // ===========================================================================
  // Ready frames
  // ===========================================================================

  logic                  trig_push_last;
  logic                  beacon_push_last;
  logic                  echo_push_last;
  logic [ ReplyLead-1:0] reply_lead;
  logic [CountWidth-1:0] trig_ready;
  logic [  NumSlots-1:0] slot_ready;
  logic [  NumSlots-1:0] slot_push;
  logic [  NumSlots-1:0] slot_drop;
  logic [  NumSlots-1:0] slot_start;
  logic                  trig_start;
  logic                  last_trigger;

  assign trig_start              = tx_start && start_type == FRAME_TRIGGER;
  assign slot_start[SlotReply]   = tx_start && start_type == FRAME_ECHO_RSP;
  assign slot_start[SlotRequest] = tx_start && start_type == FRAME_ECHO_REQ;
  assign slot_start[SlotBeacon]  = tx_start && start_type == FRAME_BEACON;
  assign slot_push[SlotReply]    = reply_lead[ReplyLead-1];
  assign slot_push[SlotRequest]  = echo_push_last;
  assign slot_push[SlotBeacon]   = beacon_push_last;
  assign slot_drop[SlotReply]    = 1'b0;
  assign slot_drop[SlotRequest]  = echo_drop;
  assign slot_drop[SlotBeacon]   = beacon_drop;

  // A push in cycle x makes its frame ready in x + LLinkPortTx, and a reply
  // is ready LLinkEcho cycles after the start word of its request arrived.
  // A drop in cycle x takes the waiting frame and the push of cycle x, so
  // neither can start from x + 1.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trig_push_last   <= 1'b0;
      beacon_push_last <= 1'b0;
      echo_push_last   <= 1'b0;
      reply_lead       <= '0;
      trig_ready       <= '0;
      slot_ready       <= '0;
      last_trigger     <= 1'b0;
    end else begin
      trig_push_last <= trig_push;
      beacon_push_last <= beacon_push && !beacon_drop;
      echo_push_last <= echo_push && !echo_drop;
      reply_lead <= ReplyLead'({reply_lead, respond_echo && rx_frame && rx_type == FRAME_ECHO_REQ});
      trig_ready <= trig_ready + CountWidth'(trig_push_last) - CountWidth'(trig_start);
      slot_ready <= ((slot_ready & ~slot_start) | slot_push) & ~slot_drop;
      if (tx_start) begin
        last_trigger <= trig_start;
      end
    end
  end

  a_trigger_ready :
  assert property (trig_start |-> trig_ready != '0)
  else $error("kq_link_port_chk: TRIGGER sent before its ready cycle");

  for (genvar k = 0; k < NumSlots; k++) begin : g_slot_ready
    a_slot_ready :
    assert property (slot_start[k] |-> slot_ready[k])
    else $error("kq_link_port_chk: frame of slot %0d sent before its ready cycle", k);

    a_slot_dropped :
    assert property (slot_drop[k] |=> !slot_start[k])
    else $error("kq_link_port_chk: frame of slot %0d sent after its drop", k);
  end

  // ===========================================================================
  // Transmit order
  // ===========================================================================

  logic slot_any;
  logic slot_turn;

  assign slot_any  = slot_ready != '0;
  assign slot_turn = slot_any && (last_trigger || trig_ready == '0);

  a_no_idle :
  assert property (!in_frame && (slot_any || trig_ready != '0) |-> tx_start)
  else $error("kq_link_port_chk: line idle with a frame ready");

  a_trigger_turn :
  assert property (trig_start |-> !slot_turn)
  else $error("kq_link_port_chk: TRIGGER sent in the turn of a waiting frame");

  a_slot_turn :
  assert property (tx_start && !trig_start |-> slot_turn)
  else $error("kq_link_port_chk: frame sent ahead of a ready TRIGGER");

  a_reply_first :
  assert property (tx_start && !trig_start && slot_ready[SlotReply] |-> slot_start[SlotReply])
  else $error("kq_link_port_chk: ECHO_RSP passed over");

  a_request_next :
  assert property (slot_start[SlotBeacon] |-> !slot_ready[SlotRequest])
  else $error("kq_link_port_chk: ECHO_REQ passed over by a BEACON");

  // ===========================================================================
  // Service
  // ===========================================================================

  // A waiting frame is served within two frame slots, one more pair of slots
  // for every frame of a higher slot that goes first.
  logic [AgeWidth-1:0] age          [NumSlots];
  logic [AgeWidth-1:0] allowed      [NumSlots];
  logic [NumSlots-1:0] higher_start;

  always_comb begin
    for (int k = 0; k < NumSlots; k++) begin
      higher_start[k] = 1'b0;
      for (int h = 0; h < k; h++) begin
        higher_start[k] |= slot_start[h];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NumSlots; k++) begin
      if (!rst_n || !slot_ready[k] || slot_start[k]) begin
        age[k]     <= '0;
        allowed[k] <= AgeWidth'(ServiceCycles - 1);
      end else begin
        age[k] <= age[k] + 1'b1;
        if (higher_start[k]) begin
          allowed[k] <= allowed[k] + AgeWidth'(ServiceCycles);
        end
      end
    end
  end

  for (genvar k = 0; k < NumSlots; k++) begin : g_service
    a_served :
    assert property (slot_ready[k] && age[k] >= allowed[k] && !higher_start[k] |-> slot_start[k])
    else $error("kq_link_port_chk: frame of slot %0d waited %0d cycles", k, age[k]);
  end

endmodule

bind kq_link_port kq_link_port_chk u_kq_link_port_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .tx_word_o   (tx_word_o),
    .tx_start    (tx_start),
    .now         (now),
    .respond_echo(respond_echo),
    .rx_frame    (rx_frame),
    .rx_crc_error(rx_crc_error),
    .rx_type     (rx_type),
    .trig_push   (trig_push),
    .trig_full   (trig_full),
    .beacon_push (beacon_push),
    .beacon_drop (beacon_drop),
    .echo_push   (echo_push),
    .echo_drop   (echo_drop)
);
