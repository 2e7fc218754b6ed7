// =============================================================================
// kq_link_port_model.sv : behavioural link port for the unit bench
// =============================================================================

module kq_link_port
  import kq_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [     LinkWordWidth-1:0] rx_word_i,
    input  logic                          rx_valid_i,
    input  logic [LinkRxLatencyWidth-1:0] rx_latency_i,
    output logic [     LinkWordWidth-1:0] tx_word_o,
    input  time_t                         now,
    input  logic                          respond_echo,
    output logic                          rx_valid,
    output logic [LinkRxLatencyWidth-1:0] rx_latency,
    output logic                          rx_frame,
    output logic                          rx_crc_error,
    output frame_type_e                   rx_type,
    output logic [                  47:0] rx_field,
    output logic [                  15:0] rx_payload,
    output time_t                         rx_arrival,
    output logic [     LinkHoldWidth-1:0] rx_echo_count,
    input  logic                          trig_push,
    input  logic [                  47:0] trig_field,
    input  logic [                  15:0] trig_payload,
    output logic                          trig_full,
    input  logic                          beacon_push,
    input  logic                          seq_load,
    input  logic [      LinkSeqWidth-1:0] seq_value,
    input  logic                          echo_push,
    input  logic [      LinkSeqWidth-1:0] echo_seq
);

  typedef logic [15:0] word_t;

  // The echo count and the hold are counted in cycles, never read from the
  // time base, which a load can step.
  time_t ticks;

  always_ff @(posedge clk) begin
    ticks <= rst_n ? ticks + 1 : '0;
  end

  function automatic word_t crc_word(word_t crc, word_t data);
    word_t value;
    value = crc;
    for (int b = 15; b >= 0; b--) begin
      if (value[15] ^ data[b]) begin
        value = (value << 1) ^ LinkCrcPoly;
      end else begin
        value = value << 1;
      end
    end
    return value;
  endfunction

  function automatic word_t frame_crc(word_t words[5]);
    word_t crc;
    crc = LinkCrcInit;
    for (int k = 0; k < 5; k++) begin
      crc = crc_word(crc, words[k]);
    end
    return crc;
  endfunction

  logic [47:0] queue_field  [2];
  word_t       queue_payload[2];
  time_t       queue_ready  [2];
  int          queue_count;
  logic        request_wait;
  time_t       request_ready;
  logic [7:0]  request_seq;
  logic        beacon_wait;
  time_t       beacon_ready;
  logic [7:0]  next_seq;
  int          tx_left;
  word_t       tx_words     [6];
  logic        last_trigger;
  logic        reply_go;
  logic        request_go;
  logic        beacon_go;
  logic        trigger_go;
  time_t       start_cycle;

  // ===========================================================================
  // Receive
  // ===========================================================================

  word_t rx_word_q;
  logic  rx_valid_q;
  int    rx_index;
  word_t rx_words  [6];
  time_t rx_start;
  time_t rx_start_tick;
  time_t last_request;
  logic  request_sent;

  // reply slot
  logic  reply_wait;
  time_t reply_ready;
  time_t reply_arrival;
  logic [7:0] reply_seq;

  assign rx_valid   = rx_valid_q;

  always_ff @(posedge clk) begin
    rx_word_q  <= rx_word_i;
    rx_valid_q <= rx_valid_i && rst_n;
    rx_latency <= rx_latency_i;
  end

  // The word of cycle a is seen here in a + 1, and the report is on the
  // outputs in a + 7.
  always_ff @(posedge clk) begin
    rx_frame     <= 1'b0;
    rx_crc_error <= 1'b0;
    if (!rst_n) begin
      rx_index   <= 0;
      reply_wait <= 1'b0;
    end else begin
      if (reply_go) begin
        reply_wait <= 1'b0;
      end
      if (!rx_valid_q) begin
        rx_index <= 0;
      end else if (rx_index == 0) begin
        if (rx_word_q[15:4] == LinkStartMark) begin
          rx_words[0] <= rx_word_q;
          rx_start    <= now - 1;
          rx_start_tick <= ticks - 1;
          rx_index    <= 1;
        end
      end else if (rx_index < 5) begin
        rx_words[rx_index] <= rx_word_q;
        rx_index           <= rx_index + 1;
      end else begin
        word_t words[5];
        logic  bad;
        for (int k = 0; k < 5; k++) begin
          words[k] = rx_words[k];
        end
        bad = frame_crc(words) != rx_word_q;
        rx_index     <= 0;
        rx_frame     <= !bad;
        rx_crc_error <= bad;
        rx_type      <= frame_type_e'(words[0][3:0]);
        rx_field     <= {words[1], words[2], words[3]};
        rx_payload   <= words[4];
        rx_arrival   <= rx_start;
        if (!request_sent || rx_start_tick - last_request >= 48'hffff) begin
          rx_echo_count <= '1;
        end else begin
          rx_echo_count <= 16'(rx_start_tick - last_request);
        end
        if (!bad && respond_echo && words[0][3:0] == FRAME_ECHO_REQ) begin
          reply_wait    <= 1'b1;
          reply_ready   <= rx_start_tick + LLinkEcho;
          reply_arrival <= rx_start_tick;
          reply_seq     <= words[3][7:0];
        end
      end
    end
  end

  // ===========================================================================
  // Transmit
  // ===========================================================================

  assign trig_full = queue_count == LinkTrigQueueDepth;

  // The decision at the end of cycle c - 1 puts a start word on the line in c.
  assign start_cycle = now + 1;

  always_comb begin
    logic idle;
    logic reply_ok;
    logic request_ok;
    logic beacon_ok;
    logic trigger_ok;
    idle       = tx_left == 0 && rst_n;
    reply_ok   = reply_wait && reply_ready <= ticks + 1;
    request_ok = request_wait && request_ready <= start_cycle;
    beacon_ok  = beacon_wait && beacon_ready <= start_cycle;
    trigger_ok = queue_count > 0 && queue_ready[0] <= start_cycle;
    reply_go   = 1'b0;
    request_go = 1'b0;
    beacon_go  = 1'b0;
    trigger_go = 1'b0;
    if (idle) begin
      if (last_trigger && (reply_ok || request_ok || beacon_ok)) begin
        reply_go   = reply_ok;
        request_go = !reply_ok && request_ok;
        beacon_go  = !reply_ok && !request_ok;
      end else if (trigger_ok) begin
        trigger_go = 1'b1;
      end else begin
        reply_go   = reply_ok;
        request_go = !reply_ok && request_ok;
        beacon_go  = !reply_ok && !request_ok && beacon_ok;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count  <= 0;
      request_wait <= 1'b0;
      beacon_wait  <= 1'b0;
      next_seq     <= '0;
      tx_left      <= 0;
      tx_word_o    <= LinkIdleWord;
      last_trigger <= 1'b0;
      request_sent <= 1'b0;
    end else begin
      word_t words[5];
      int    count;
      logic  started;
      count   = queue_count;
      started = 1'b1;

      if (tx_left > 0) begin
        tx_word_o <= tx_words[6-tx_left];
        tx_left   <= tx_left - 1;
        started   = 1'b0;
      end else if (trigger_go) begin
        words[0] = {LinkStartMark, FRAME_TRIGGER};
        words[1] = queue_field[0][47:32];
        words[2] = queue_field[0][31:16];
        words[3] = queue_field[0][15:0];
        words[4] = queue_payload[0];
        next_seq     <= queue_payload[0][15:8] + 1'b1;
        last_trigger <= 1'b1;
        queue_field[0]   <= queue_field[1];
        queue_payload[0] <= queue_payload[1];
        queue_ready[0]   <= queue_ready[1];
        count = count - 1;
      end else if (reply_go) begin
        time_t hold;
        hold = ticks + 1 - reply_arrival;
        words[0] = {LinkStartMark, FRAME_ECHO_RSP};
        words[1] = '0;
        words[2] = '0;
        words[3] = {rx_latency_i, reply_seq};
        words[4] = hold >= 48'hffff ? 16'hffff : hold[15:0];
        last_trigger <= 1'b0;
      end else if (request_go) begin
        words[0] = {LinkStartMark, FRAME_ECHO_REQ};
        words[1] = '0;
        words[2] = '0;
        words[3] = {8'd0, request_seq};
        words[4] = '0;
        request_wait <= 1'b0;
        request_sent <= 1'b1;
        last_request <= ticks + 1;
        last_trigger <= 1'b0;
      end else if (beacon_go) begin
        words[0] = {LinkStartMark, FRAME_BEACON};
        words[1] = start_cycle[47:32];
        words[2] = start_cycle[31:16];
        words[3] = start_cycle[15:0];
        words[4] = {next_seq, 8'd0};
        beacon_wait  <= 1'b0;
        last_trigger <= 1'b0;
      end else begin
        tx_word_o <= LinkIdleWord;
        started = 1'b0;
      end

      if (started) begin
        tx_word_o <= words[0];
        for (int k = 0; k < 5; k++) begin
          tx_words[k+1] <= k < 4 ? words[k+1] : frame_crc(words);
        end
        tx_left <= 5;
      end

      if (seq_load) begin
        next_seq <= seq_value;
      end
      if (trig_push) begin
        assert (count < LinkTrigQueueDepth)
        else $error("kq_link_port model: trigger push while full");
        queue_field[count]   <= trig_field;
        queue_payload[count] <= trig_payload;
        queue_ready[count]   <= now + LLinkPortTx;
        if (count == 0 && trigger_go) begin
          queue_field[0]   <= trig_field;
          queue_payload[0] <= trig_payload;
          queue_ready[0]   <= now + LLinkPortTx;
        end
        count = count + 1;
      end
      queue_count <= count;

      if (echo_push) begin
        request_wait  <= 1'b1;
        request_ready <= now + LLinkPortTx;
        request_seq   <= echo_seq;
      end
      if (beacon_push) begin
        beacon_wait  <= 1'b1;
        beacon_ready <= now + LLinkPortTx;
      end
    end
  end

endmodule
