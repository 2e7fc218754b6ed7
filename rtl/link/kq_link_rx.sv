// =============================================================================
// kq_link_rx.sv : link receiver, frame hunt, CRC check and decode
// =============================================================================

module kq_link_rx
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic  [     LinkWordWidth-1:0] rx_word_i,
    input logic                           rx_valid_i,
    input logic  [LinkRxLatencyWidth-1:0] rx_latency_i,
    input time_t                          now,
    input logic                           echo_start,

    output logic                                 rx_valid,
    output logic        [LinkRxLatencyWidth-1:0] rx_latency,
    output logic                                 rx_frame,
    output logic                                 rx_crc_error,
    output frame_type_e                          rx_type,
    output logic        [                  47:0] rx_field,
    output logic        [                  15:0] rx_payload,
    output time_t                                rx_arrival,
    output logic        [     LinkHoldWidth-1:0] rx_echo_count
);

  localparam int PositionWidth = $clog2(LinkFrameWords);
  localparam logic [PositionWidth-1:0] LastWord = PositionWidth'(LinkFrameWords - 1);
  localparam logic [PositionWidth-1:0] PayloadWord = PositionWidth'(LinkFrameWords - 2);
  localparam logic [LinkHoldWidth-1:0] CountMax = '1;

  // ===========================================================================
  // Input registers
  // ===========================================================================

  logic  [LinkWordWidth-1:0] word;
  time_t                     now_last;
  logic  [LinkHoldWidth-1:0] echo_elapsed;
  logic  [LinkHoldWidth-1:0] echo_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word       <= LinkIdleWord;
      rx_valid   <= 1'b0;
      rx_latency <= '0;
    end else begin
      word       <= rx_word_i;
      rx_valid   <= rx_valid_i;
      rx_latency <= rx_latency_i;
    end
  end

  // Echo count and time of the cycle in which a word is on the receive port,
  // delayed to line up with the registered word.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      echo_elapsed <= CountMax;
      echo_count   <= CountMax;
    end else begin
      if (echo_start) begin
        echo_elapsed <= LinkHoldWidth'(1);
      end else if (echo_elapsed != CountMax) begin
        echo_elapsed <= echo_elapsed + 1'b1;
      end
      echo_count <= echo_start ? '0 : echo_elapsed;
    end
  end

  always_ff @(posedge clk) begin
    now_last <= now;
  end

  // ===========================================================================
  // Frame hunt
  // ===========================================================================

  logic                     in_frame;
  logic [PositionWidth-1:0] position;
  logic                     start;
  logic                     last_word;

  assign start     = !in_frame && rx_valid && word[LinkWordWidth-1:4] == LinkStartMark;
  assign last_word = in_frame && rx_valid && position == LastWord;

  // A receive valid that falls inside a frame drops the words taken so far.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
      position <= '0;
    end else begin
      if (start) begin
        in_frame <= 1'b1;
        position <= PositionWidth'(1);
      end else if (in_frame) begin
        if (!rx_valid || position == LastWord) begin
          in_frame <= 1'b0;
        end
        position <= position + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Frame assembly and CRC
  // ===========================================================================

  logic [LinkWordWidth-1:0] crc;
  logic [LinkWordWidth-1:0] crc_base;
  logic [LinkWordWidth-1:0] crc_next;

  assign crc_base = start ? LinkCrcInit : crc;

  kq_link_crc u_crc (
      .crc_i (crc_base),
      .word_i(word),
      .crc_o (crc_next)
  );

  // The assembled fields are read in the report cycle only. The next frame
  // starts overwriting them one cycle later.
  always_ff @(posedge clk) begin
    if (start) begin
      rx_type       <= frame_type_e'(word[3:0]);
      rx_arrival    <= now_last;
      rx_echo_count <= echo_count;
    end
    if (start || (in_frame && position < LastWord)) begin
      crc <= crc_next;
    end
    if (in_frame && position < PayloadWord) begin
      rx_field <= {rx_field[31:0], word};
    end
    if (in_frame && position == PayloadWord) begin
      rx_payload <= word;
    end
  end

  // ===========================================================================
  // Report
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_frame     <= 1'b0;
      rx_crc_error <= 1'b0;
    end else begin
      rx_frame     <= last_word && word == crc;
      rx_crc_error <= last_word && word != crc;
    end
  end

endmodule
