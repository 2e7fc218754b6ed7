// =============================================================================
// kq_link_tx_formal.sv : whole frames and slot service of kq_link_tx
// =============================================================================

module kq_link_tx_formal
  import kq_pkg::*;
#(
    parameter bit CheckControl = 1'b1,
    parameter bit CheckCrc     = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input time_t                          now,
    input logic  [LinkRxLatencyWidth-1:0] rx_latency,
    input logic                           trig_push,
    input logic  [                  47:0] trig_field,
    input logic  [                  15:0] trig_payload,
    input logic                           beacon_push,
    input logic                           beacon_drop,
    input logic                           seq_load,
    input logic  [      LinkSeqWidth-1:0] seq_value,
    input logic                           echo_push,
    input logic                           echo_drop,
    input logic  [      LinkSeqWidth-1:0] echo_seq,
    input logic                           reply_push,
    input logic  [      LinkSeqWidth-1:0] reply_seq
);

  localparam int PositionWidth = $clog2(LinkFrameWords);
  localparam logic [PositionWidth-1:0] LastWord = PositionWidth'(LinkFrameWords - 1);
  localparam int ServiceCycles = 2 * LinkFrameWords;
  localparam int AgeWidth = $clog2(ServiceCycles + 1);
  localparam int NumSlots = 3;
  localparam int SlotReply = 0;
  localparam int SlotRequest = 1;
  localparam int SlotBeacon = 2;

  logic [LinkWordWidth-1:0] tx_word_o;
  logic                     tx_start;
  logic                     echo_start;
  logic                     trig_full;

  kq_link_tx u_dut (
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

  // ===========================================================================
  // Frame on the line
  // ===========================================================================

  logic        [PositionWidth-1:0] position;
  logic                            in_frame;
  logic        [LinkWordWidth-1:0] crc;
  logic        [LinkWordWidth-1:0] crc_base;
  logic        [LinkWordWidth-1:0] crc_next;
  frame_type_e                     start_type;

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
  end

  // ===========================================================================
  // Ready frames
  // ===========================================================================

  logic [NumSlots-1:0] slot_push;
  logic [NumSlots-1:0] slot_push_last;
  logic [NumSlots-1:0] slot_drop;
  logic [NumSlots-1:0] slot_drop_last;
  logic [NumSlots-1:0] slot_ready;
  logic [NumSlots-1:0] slot_start;
  logic                trig_start;
  logic                last_trigger;
  logic [AgeWidth-1:0] age            [NumSlots];

  assign slot_push[SlotReply]    = reply_push;
  assign slot_push[SlotRequest]  = echo_push;
  assign slot_push[SlotBeacon]   = beacon_push;
  assign slot_drop[SlotReply]    = 1'b0;
  assign slot_drop[SlotRequest]  = echo_drop;
  assign slot_drop[SlotBeacon]   = beacon_drop;
  assign trig_start              = tx_start && start_type == FRAME_TRIGGER;
  assign slot_start[SlotReply]   = tx_start && start_type == FRAME_ECHO_RSP;
  assign slot_start[SlotRequest] = tx_start && start_type == FRAME_ECHO_REQ;
  assign slot_start[SlotBeacon]  = tx_start && start_type == FRAME_BEACON;

  // A drop takes the waiting frame and the push of its own cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_push_last <= '0;
      slot_drop_last <= '0;
      slot_ready     <= '0;
      last_trigger   <= 1'b0;
    end else begin
      slot_push_last <= slot_push & ~slot_drop;
      slot_drop_last <= slot_drop;
      slot_ready     <= ((slot_ready & ~slot_start) | slot_push_last) & ~slot_drop;
      if (tx_start) begin
        last_trigger <= trig_start;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NumSlots; k++) begin
      if (!rst_n || !slot_ready[k] || slot_start[k]) begin
        age[k] <= '0;
      end else if (age[k] != '1) begin
        age[k] <= age[k] + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  // The trigger queue is the only competition of a waiting frame, so a slot
  // is pushed only while the other two are empty.
  always_comb begin
    if (rst_n) begin
      assume (!(trig_push && trig_full));
      for (int k = 0; k < NumSlots; k++) begin
        if (slot_push[k]) begin
          assume (((slot_ready | slot_push_last | slot_push) & ~(NumSlots'(1) << k)) == '0);
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
      // whole frames
      if (CheckControl) begin
        if (in_frame) begin
          assert (!tx_start);
        end
        if (!in_frame && !tx_start) begin
          assert (tx_word_o == LinkIdleWord);
        end
        if (tx_start) begin
          assert (tx_word_o[LinkWordWidth-1:4] == LinkStartMark);
        end
      end
      if (CheckCrc && position == LastWord) begin
        assert (tx_word_o == crc);
      end

      // served within two frame slots of the ready cycle
      if (CheckControl) begin
        for (int k = 0; k < NumSlots; k++) begin
          if (slot_ready[k]) begin
            assert (int'(age[k]) < ServiceCycles);
          end
          if (slot_start[k]) begin
            assert (slot_ready[k]);
            assert (!slot_drop_last[k]);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Cover
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (slot_start[SlotBeacon] && last_trigger);
      cover (slot_start[SlotBeacon] && last_trigger && int'(age[SlotBeacon]) == ServiceCycles - 1);
      cover (slot_start[SlotReply] && last_trigger && trig_full);
      cover (slot_drop[SlotBeacon] && slot_ready[SlotBeacon] && !slot_start[SlotBeacon]);
      cover (slot_drop[SlotRequest] && slot_ready[SlotRequest] && !slot_start[SlotRequest]);
    end
  end

  // reset in the first cycle
  logic past_valid = 1'b0;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  always_comb begin
    if (!past_valid) begin
      assume (!rst_n);
    end
  end

endmodule
