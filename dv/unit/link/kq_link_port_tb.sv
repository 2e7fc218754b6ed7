// =============================================================================
// kq_link_port_tb.sv : two link ports back to back through a faulty line
// =============================================================================

module kq_link_port_tb;
  import kq_pkg::*;

  localparam int Cycles = 400000;
  localparam int WatchdogCycles = Cycles + 100;
  localparam int ResetCycles = 4;
  localparam int ResetPerMillion = 10;
  localparam int PhaseCycles = 4096;
  localparam int QuietCycles = 70000;
  localparam int MaxDelay = 40;
  localparam int MinCover = 20;
  localparam int NumPorts = 2;
  localparam int NumSlots = 3;
  localparam int NumTypes = 16;

  localparam int SlotReply = 0;
  localparam int SlotRequest = 1;
  localparam int SlotBeacon = 2;

  localparam int PortUp = 0;
  localparam int PortDown = 1;

  localparam logic [LinkHoldWidth-1:0] HoldMax = '1;

  typedef logic [LinkWordWidth-1:0] word_t;

  logic                                 clk;
  logic                                 rst_n;
  int                                   cycle;
  int                                   errors;

  // ===========================================================================
  // Ports
  // ===========================================================================

  time_t                                now;
  word_t                                rx_word_i    [NumPorts];
  logic        [          NumPorts-1:0] rx_valid_i;
  logic        [LinkRxLatencyWidth-1:0] rx_latency_i [NumPorts];
  word_t                                tx_word_o    [NumPorts];
  logic        [          NumPorts-1:0] rx_valid;
  logic        [LinkRxLatencyWidth-1:0] rx_latency   [NumPorts];
  logic        [          NumPorts-1:0] rx_frame;
  logic        [          NumPorts-1:0] rx_crc_error;
  frame_type_e                          rx_type      [NumPorts];
  logic        [                  47:0] rx_field     [NumPorts];
  logic        [                  15:0] rx_payload   [NumPorts];
  time_t                                rx_arrival   [NumPorts];
  logic        [     LinkHoldWidth-1:0] rx_echo_count[NumPorts];
  logic        [          NumPorts-1:0] trig_push;
  logic        [                  47:0] trig_field   [NumPorts];
  logic        [                  15:0] trig_payload [NumPorts];
  logic        [          NumPorts-1:0] trig_full;
  logic        [          NumPorts-1:0] beacon_push;
  logic        [          NumPorts-1:0] beacon_drop;
  logic        [          NumPorts-1:0] seq_load;
  logic        [      LinkSeqWidth-1:0] seq_value    [NumPorts];
  logic        [          NumPorts-1:0] echo_push;
  logic        [          NumPorts-1:0] echo_drop;
  logic        [      LinkSeqWidth-1:0] echo_seq     [NumPorts];

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    kq_link_port u_port (
        .clk          (clk),
        .rst_n        (rst_n),
        .rx_word_i    (rx_word_i[p]),
        .rx_valid_i   (rx_valid_i[p]),
        .rx_latency_i (rx_latency_i[p]),
        .tx_word_o    (tx_word_o[p]),
        .now          (now),
        .respond_echo (p == PortDown),
        .rx_valid     (rx_valid[p]),
        .rx_latency   (rx_latency[p]),
        .rx_frame     (rx_frame[p]),
        .rx_crc_error (rx_crc_error[p]),
        .rx_type      (rx_type[p]),
        .rx_field     (rx_field[p]),
        .rx_payload   (rx_payload[p]),
        .rx_arrival   (rx_arrival[p]),
        .rx_echo_count(rx_echo_count[p]),
        .trig_push    (trig_push[p]),
        .trig_field   (trig_field[p]),
        .trig_payload (trig_payload[p]),
        .trig_full    (trig_full[p]),
        .beacon_push  (beacon_push[p]),
        .beacon_drop  (beacon_drop[p]),
        .seq_load     (seq_load[p]),
        .seq_value    (seq_value[p]),
        .echo_push    (echo_push[p]),
        .echo_drop    (echo_drop[p]),
        .echo_seq     (echo_seq[p])
    );
  end

  // ===========================================================================
  // Clock and watchdog
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL kq_link_port_tb: watchdog expired at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // ===========================================================================
  // Reference CRC
  // ===========================================================================

  function automatic word_t crc_of(word_t words[LinkFrameWords]);
    word_t crc;
    crc = LinkCrcInit;
    for (int w = 0; w < LinkFrameWords - 1; w++) begin
      for (int i = LinkWordWidth - 1; i >= 0; i--) begin
        if (crc[LinkWordWidth-1] ^ words[w][i]) begin
          crc = (crc << 1) ^ LinkCrcPoly;
        end else begin
          crc = crc << 1;
        end
      end
    end
    return crc;
  endfunction

  // CRC-16 with this polynomial and start value gives 0x29b1 over "123456789".
  function automatic bit crc_self_test();
    word_t crc;
    byte   text[9] = '{"1", "2", "3", "4", "5", "6", "7", "8", "9"};
    crc = LinkCrcInit;
    foreach (text[b]) begin
      for (int i = 7; i >= 0; i--) begin
        if (crc[LinkWordWidth-1] ^ text[b][i]) begin
          crc = (crc << 1) ^ LinkCrcPoly;
        end else begin
          crc = crc << 1;
        end
      end
    end
    return crc == 16'h29b1;
  endfunction

  // ===========================================================================
  // Transmit model
  // ===========================================================================

  typedef struct {
    int                      ready;
    logic [LinkSeqWidth-1:0] seq;
    int                      arrival;
  } slot_entry_t;

  typedef struct {
    int          ready;
    logic [47:0] field;
    logic [15:0] payload;
  } trigger_entry_t;

  trigger_entry_t                    trig_queue       [NumPorts] [             $];
  slot_entry_t                       slots            [NumPorts] [      NumSlots] [$];
  bit                                last_trigger     [NumPorts];
  logic           [LinkSeqWidth-1:0] next_seq         [NumPorts];
  bit                                load_pending     [NumPorts];
  logic           [LinkSeqWidth-1:0] load_value       [NumPorts];
  int                                frame_start      [NumPorts];
  word_t                             frame_words      [NumPorts] [LinkFrameWords];
  int                                request_start    [NumPorts];

  // coverage
  int                                sent_cover       [NumPorts] [      NumTypes];
  int                                overtake_cover;
  int                                full_cover;
  int                                packed_cover;
  int                                replace_cover;
  int                                late_reply_cover;
  int                                load_cover;
  int                                drop_cover       [NumSlots];

  task automatic reset_transmit(int p);
    trig_queue[p].delete();
    for (int k = 0; k < NumSlots; k++) begin
      slots[p][k].delete();
    end
    last_trigger[p]  = 1'b0;
    next_seq[p]      = '0;
    load_pending[p]  = 1'b0;
    frame_start[p]   = -LinkFrameWords;
    request_start[p] = -1;
  endtask

  task automatic form_frame(int p, frame_type_e kind, logic [47:0] field, word_t payload);
    frame_words[p][0] = {LinkStartMark, kind};
    frame_words[p][1] = field[47:32];
    frame_words[p][2] = field[31:16];
    frame_words[p][3] = field[15:0];
    frame_words[p][4] = payload;
    frame_words[p][5] = crc_of(frame_words[p]);
  endtask

  // Transmit order of the slots and the trigger queue, judged in the start
  // cycle from the frames whose ready cycle has come.
  task automatic step_transmit(int p, int c);
    bit                    slot_ready    [NumSlots];
    bit                    any_slot;
    bit                    trigger_ready;
    int                    pick;
    slot_entry_t           entry;
    trigger_entry_t        trigger;
    logic           [47:0] field;
    word_t                 expected;
    int                    hold;

    if (load_pending[p]) begin
      next_seq[p]     = load_value[p];
      load_pending[p] = 1'b0;
    end

    if (c >= frame_start[p] + LinkFrameWords) begin
      any_slot = 1'b0;
      for (int k = 0; k < NumSlots; k++) begin
        while (slots[p][k].size() > 1 && slots[p][k][1].ready <= c) begin
          void'(slots[p][k].pop_front());
          replace_cover++;
        end
        slot_ready[k] = slots[p][k].size() > 0 && slots[p][k][0].ready <= c;
        any_slot |= slot_ready[k];
      end
      trigger_ready = trig_queue[p].size() > 0 && trig_queue[p][0].ready <= c;

      pick = -1;
      if (any_slot && (last_trigger[p] || !trigger_ready)) begin
        for (int k = NumSlots - 1; k >= 0; k--) begin
          if (slot_ready[k]) pick = k;
        end
        if (trigger_ready) overtake_cover++;
      end else if (trigger_ready) begin
        pick = NumSlots;
      end

      if (pick == NumSlots) begin
        trigger = trig_queue[p].pop_front();
        form_frame(p, FRAME_TRIGGER, trigger.field, trigger.payload);
        next_seq[p]     = trigger.payload[FrameTrigSeqLsb+:LinkSeqWidth] + 1'b1;
        load_pending[p] = 1'b0;
        if (last_trigger[p] && c == frame_start[p] + LinkFrameWords) packed_cover++;
        last_trigger[p] = 1'b1;
        frame_start[p]  = c;
        sent_cover[p][FRAME_TRIGGER]++;
      end else if (pick >= 0) begin
        entry = slots[p][pick].pop_front();
        case (pick)
          SlotReply: begin
            hold = c - entry.arrival;
            field = '0;
            field[FrameEchoSeqLsb+:LinkSeqWidth] = entry.seq;
            field[FrameEchoLatencyLsb+:LinkRxLatencyWidth] = rx_latency_i[p];
            form_frame(p, FRAME_ECHO_RSP, field, (hold > int'(HoldMax)) ? HoldMax : word_t'(hold));
            if (hold > LLinkEcho) late_reply_cover++;
            sent_cover[p][FRAME_ECHO_RSP]++;
          end
          SlotRequest: begin
            field = '0;
            field[FrameEchoSeqLsb+:LinkSeqWidth] = entry.seq;
            form_frame(p, FRAME_ECHO_REQ, field, '0);
            request_start[p] = c;
            sent_cover[p][FRAME_ECHO_REQ]++;
          end
          default: begin
            form_frame(p, FRAME_BEACON, now, word_t'(next_seq[p]) << FrameBeaconSeqLsb);
            sent_cover[p][FRAME_BEACON]++;
          end
        endcase
        last_trigger[p] = 1'b0;
        frame_start[p]  = c;
      end
    end

    expected = (c < frame_start[p] + LinkFrameWords) ? frame_words[p][c-frame_start[p]] :
        LinkIdleWord;
    if (tx_word_o[p] !== expected) begin
      $display("FAIL cycle %0d: port %0d tx word %h, expected %h", c, p, tx_word_o[p], expected);
      errors++;
    end
    if (trig_full[p] !== (trig_queue[p].size() == LinkTrigQueueDepth)) begin
      $display("FAIL cycle %0d: port %0d trig_full %b with %0d queued", c, p, trig_full[p],
               trig_queue[p].size());
      errors++;
    end
    if (trig_full[p]) full_cover++;
  endtask

  // A drop takes the frames that wait for a start from the next cycle and
  // the push of its own cycle.
  task automatic drop_slot(int p, int k, int c);
    foreach (slots[p][k][i]) begin
      if (slots[p][k][i].ready <= c + 1) begin
        drop_cover[k]++;
        break;
      end
    end
    slots[p][k].delete();
  endtask

  // Requests of the cycle, taken after its decision
  task automatic take_pushes(int p, int c);
    slot_entry_t entry;
    if (trig_push[p]) begin
      trig_queue[p].push_back('{c + LLinkPortTx, trig_field[p], trig_payload[p]});
    end
    if (beacon_push[p]) begin
      slots[p][SlotBeacon].push_back('{c + LLinkPortTx, '0, 0});
    end
    if (echo_push[p]) begin
      entry = '{c + LLinkPortTx, echo_seq[p], 0};
      slots[p][SlotRequest].push_back(entry);
    end
    if (beacon_drop[p]) begin
      drop_slot(p, SlotBeacon, c);
    end
    if (echo_drop[p]) begin
      drop_slot(p, SlotRequest, c);
    end
    if (seq_load[p]) begin
      load_pending[p] = 1'b1;
      load_value[p]   = seq_value[p];
      load_cover++;
    end
  endtask

  // ===========================================================================
  // Receive model
  // ===========================================================================

  typedef struct {
    int                       due;
    bit                       good;
    frame_type_e              kind;
    logic [47:0]              field;
    word_t                    payload;
    time_t                    arrival;
    logic [LinkHoldWidth-1:0] count;
  } report_t;

  bit                               in_frame        [NumPorts];
  int                               word_count      [NumPorts];
  word_t                            rx_words        [NumPorts] [LinkFrameWords];
  int                               rx_start        [NumPorts];
  time_t                            rx_start_time   [NumPorts];
  logic    [     LinkHoldWidth-1:0] rx_start_count  [NumPorts];
  report_t                          reports         [NumPorts] [             $];
  logic                             valid_last      [NumPorts];
  logic    [LinkRxLatencyWidth-1:0] latency_last    [NumPorts];

  int                               good_cover      [NumPorts] [      NumTypes];
  int                               crc_cover;
  int                               cut_cover;
  int                               saturated_cover;

  task automatic reset_receive(int p);
    in_frame[p]   = 1'b0;
    word_count[p] = 0;
    reports[p].delete();
    valid_last[p]   = 1'b0;
    latency_last[p] = '0;
  endtask

  task automatic step_receive(int p, int c);
    report_t     report;
    slot_entry_t reply;
    int          elapsed;
    word_t       w;

    w = rx_word_i[p];
    if (in_frame[p]) begin
      if (!rx_valid_i[p]) begin
        in_frame[p] = 1'b0;
        cut_cover++;
      end else begin
        rx_words[p][word_count[p]] = w;
        word_count[p]++;
        if (word_count[p] == LinkFrameWords) begin
          in_frame[p]    = 1'b0;
          report.due     = rx_start[p] + LLinkCheck - 1;
          report.good    = rx_words[p][LinkFrameWords-1] == crc_of(rx_words[p]);
          report.kind    = frame_type_e'(rx_words[p][0][3:0]);
          report.field   = {rx_words[p][1], rx_words[p][2], rx_words[p][3]};
          report.payload = rx_words[p][4];
          report.arrival = rx_start_time[p];
          report.count   = rx_start_count[p];
          reports[p].push_back(report);
          if (!report.good) crc_cover++;
          if (report.good) good_cover[p][report.kind]++;
          if (report.good && report.count == HoldMax) saturated_cover++;
          if (report.good && report.kind == FRAME_ECHO_REQ && p == PortDown) begin
            reply = '{
                rx_start[p] + LLinkEcho,
                report.field[FrameEchoSeqLsb+:LinkSeqWidth],
                rx_start[p]
            };
            slots[p][SlotReply].push_back(reply);
          end
        end
      end
    end else if (rx_valid_i[p] && w[LinkWordWidth-1:4] == LinkStartMark) begin
      in_frame[p] = 1'b1;
      word_count[p] = 1;
      rx_words[p][0] = w;
      rx_start[p] = c;
      rx_start_time[p] = now;
      elapsed = c - request_start[p];
      rx_start_count[p] = (request_start[p] < 0 || elapsed > int'(HoldMax)) ? HoldMax :
          LinkHoldWidth'(elapsed);
    end
  endtask

  task automatic check_receive(int p, int c);
    report_t report;
    bit      due;
    due = reports[p].size() > 0 && reports[p][0].due == c;
    if (due) begin
      report = reports[p].pop_front();
      if (rx_frame[p] !== report.good || rx_crc_error[p] !== !report.good) begin
        $display("FAIL cycle %0d: port %0d report frame %b crc error %b, expected good %b", c, p,
                 rx_frame[p], rx_crc_error[p], report.good);
        errors++;
      end else if (rx_type[p] !== report.kind || rx_field[p] !== report.field ||
                   rx_payload[p] !== report.payload || rx_arrival[p] !== report.arrival ||
                   rx_echo_count[p] !== report.count) begin
        $display(
            "FAIL cycle %0d: port %0d frame %h %h %h at %0d count %0d, expected %h %h %h at %0d count %0d",
            c, p, rx_type[p], rx_field[p], rx_payload[p], rx_arrival[p], rx_echo_count[p],
            report.kind, report.field, report.payload, report.arrival, report.count);
        errors++;
      end
    end else if (rx_frame[p] !== 1'b0 || rx_crc_error[p] !== 1'b0) begin
      $display("FAIL cycle %0d: port %0d unexpected report frame %b crc error %b", c, p,
               rx_frame[p], rx_crc_error[p]);
      errors++;
    end
    if (reports[p].size() > 0 && reports[p][0].due < c) begin
      $display("FAIL cycle %0d: port %0d report of cycle %0d missing", c, p, reports[p][0].due);
      void'(reports[p].pop_front());
      errors++;
    end
    if (rx_valid[p] !== valid_last[p] || rx_latency[p] !== latency_last[p]) begin
      $display("FAIL cycle %0d: port %0d rx_valid %b latency %0d, expected %b %0d", c, p,
               rx_valid[p], rx_latency[p], valid_last[p], latency_last[p]);
      errors++;
    end
  endtask

  // ===========================================================================
  // Line
  // ===========================================================================

  // line[p] carries the words sent by port p towards the other port
  word_t line          [NumPorts] [MaxDelay];
  int    delay         [NumPorts];
  int    flip_permille;
  int    cut_hold      [NumPorts];

  task automatic draw_line();
    for (int p = 0; p < NumPorts; p++) begin
      delay[p] = $urandom_range(1, MaxDelay - 1);
      for (int i = 0; i < MaxDelay; i++) begin
        line[p][i] = LinkIdleWord;
      end
    end
  endtask

  // Words on the line move one place per cycle, and a flip hits one bit.
  task automatic step_line();
    word_t sent;
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = MaxDelay - 1; i > 0; i--) begin
        line[p][i] = line[p][i-1];
      end
      sent = tx_word_o[p];
      if ($urandom_range(999) < flip_permille) begin
        sent[$urandom_range(LinkWordWidth-1)] ^= 1'b1;
      end
      line[p][0] = sent;
    end
    for (int p = 0; p < NumPorts; p++) begin
      rx_word_i[p] = line[1-p][delay[1-p]];
    end
  endtask

  // ===========================================================================
  // Stimulus and model step
  // ===========================================================================

  int                      trigger_percent;
  int                      beacon_permille;
  int                      echo_permille;
  int                      cut_permille;
  int                      drop_permille;
  bit                      back_to_back;
  bit                      quiet_echo;
  logic [LinkSeqWidth-1:0] trigger_seq     [NumPorts];
  logic [LinkSeqWidth-1:0] request_seq     [NumPorts];

  task automatic reset_all();
    for (int p = 0; p < NumPorts; p++) begin
      reset_transmit(p);
      reset_receive(p);
      trigger_seq[p] = '0;
      request_seq[p] = '0;
    end
  endtask

  task automatic draw_phase();
    int choice;
    choice          = $urandom_range(99);
    back_to_back    = choice < 25;
    trigger_percent = back_to_back ? 100 : $urandom_range(0, 12);
    beacon_permille = $urandom_range(0, 60);
    echo_permille   = $urandom_range(0, 60);
    flip_permille   = ($urandom_range(3) == 0) ? 0 : $urandom_range(1, 12);
    cut_permille    = $urandom_range(0, 3);
    drop_permille   = ($urandom_range(1) == 0) ? 0 : $urandom_range(1, 20);
  endtask

  // Inputs of a cycle are drawn on its falling edge, and the model then
  // steps through the cycle and compares the outputs.
  initial begin
    bit reset_cycle;

    if (!crc_self_test()) begin
      $display("FAIL kq_link_port_tb: reference CRC check value");
      $fatal(1);
    end

    for (int p = 0; p < NumPorts; p++) begin
      for (int t = 0; t < NumTypes; t++) begin
        sent_cover[p][t] = 0;
        good_cover[p][t] = 0;
      end
      rx_valid_i[p]   = 1'b0;
      rx_latency_i[p] = '0;
      rx_word_i[p]    = LinkIdleWord;
      cut_hold[p]     = 0;
    end
    overtake_cover   = 0;
    full_cover       = 0;
    packed_cover     = 0;
    replace_cover    = 0;
    late_reply_cover = 0;
    load_cover       = 0;
    drop_cover       = '{default: 0};
    crc_cover        = 0;
    cut_cover        = 0;
    saturated_cover  = 0;
    quiet_echo       = 1'b0;
    now              = '0;
    trig_push        = '0;
    beacon_push      = '0;
    beacon_drop      = '0;
    seq_load         = '0;
    echo_push        = '0;
    echo_drop        = '0;
    draw_line();
    draw_phase();
    reset_all();

    forever begin
      @(negedge clk);
      reset_cycle = !rst_n;
      rst_n = !(cycle < ResetCycles || $urandom_range(999999) < ResetPerMillion);

      // Phases, with one long stretch without echo requests so that the
      // echo count saturates
      if (cycle % PhaseCycles == 0) begin
        draw_phase();
      end
      quiet_echo = cycle >= Cycles / 2 && cycle < Cycles / 2 + QuietCycles;

      // Time base, with now and then a load
      if ($urandom_range(9999) == 0) begin
        now = TimeWidth'({$urandom, $urandom});
      end else begin
        now = now + 1'b1;
      end

      // Receive valid and latency, the latency changing only while valid is low
      for (int p = 0; p < NumPorts; p++) begin
        if (cut_hold[p] > 0) begin
          cut_hold[p]--;
          rx_valid_i[p] = 1'b0;
          if ($urandom_range(3) == 0) rx_latency_i[p] = LinkRxLatencyWidth'($urandom);
        end else if ($urandom_range(999) < cut_permille || cycle < ResetCycles + 2) begin
          cut_hold[p]   = $urandom_range(1, 20);
          rx_valid_i[p] = 1'b0;
        end else begin
          rx_valid_i[p] = 1'b1;
        end
      end

      // Requests
      for (int p = 0; p < NumPorts; p++) begin
        trig_push[p] = rst_n && !trig_full[p] && $urandom_range(99) < trigger_percent;
        trig_field[p] = 48'({$urandom, $urandom});
        trig_payload[p] = {trigger_seq[p], 4'h0, 4'($urandom)};
        if (trig_push[p]) trigger_seq[p]++;
        beacon_push[p] = rst_n && $urandom_range(999) < beacon_permille;
        beacon_drop[p] = $urandom_range(999) < drop_permille;
        echo_push[p] = rst_n && !quiet_echo && $urandom_range(999) < echo_permille;
        echo_seq[p] = request_seq[p];
        if (echo_push[p]) request_seq[p]++;
        echo_drop[p] = $urandom_range(999) < drop_permille;
        seq_load[p]  = rst_n && $urandom_range(999) < 2;
        seq_value[p] = LinkSeqWidth'($urandom);
      end

      // Model of the cycle. After a reset cycle every output is at its reset
      // value and the model starts again.
      if (reset_cycle) begin
        reset_all();
      end
      for (int p = 0; p < NumPorts; p++) begin
        step_transmit(p, cycle);
      end
      step_line();
      for (int p = 0; p < NumPorts; p++) begin
        check_receive(p, cycle);
        step_receive(p, cycle);
        take_pushes(p, cycle);
        valid_last[p]   = rst_n ? rx_valid_i[p] : 1'b0;
        latency_last[p] = rst_n ? rx_latency_i[p] : '0;
      end
    end
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  initial begin
    cycle  = 0;
    errors = 0;
    rst_n  = 1'b0;

    wait (cycle == Cycles + 2);

    $display("frames sent, up: beacon %0d request %0d reply %0d trigger %0d",
             sent_cover[PortUp][FRAME_BEACON], sent_cover[PortUp][FRAME_ECHO_REQ],
             sent_cover[PortUp][FRAME_ECHO_RSP], sent_cover[PortUp][FRAME_TRIGGER]);
    $display("frames sent, down: beacon %0d request %0d reply %0d trigger %0d",
             sent_cover[PortDown][FRAME_BEACON], sent_cover[PortDown][FRAME_ECHO_REQ],
             sent_cover[PortDown][FRAME_ECHO_RSP], sent_cover[PortDown][FRAME_TRIGGER]);
    $display("good frames, up: beacon %0d reply %0d trigger %0d; down: request %0d",
             good_cover[PortUp][FRAME_BEACON], good_cover[PortUp][FRAME_ECHO_RSP],
             good_cover[PortUp][FRAME_TRIGGER], good_cover[PortDown][FRAME_ECHO_REQ]);
    $display("crc errors %0d, cut frames %0d, saturated echo counts %0d", crc_cover, cut_cover,
             saturated_cover);
    $display("overtakes %0d, full queue cycles %0d, packed triggers %0d, replaced %0d",
             overtake_cover, full_cover, packed_cover, replace_cover);
    $display("late replies %0d, sequence loads %0d", late_reply_cover, load_cover);
    $display("dropped while waiting: beacon %0d request %0d", drop_cover[SlotBeacon],
             drop_cover[SlotRequest]);
    if (sent_cover[PortUp][FRAME_BEACON] < MinCover || sent_cover[PortUp][FRAME_ECHO_REQ] < MinCover ||
        sent_cover[PortDown][FRAME_ECHO_RSP] < MinCover ||
        sent_cover[PortDown][FRAME_TRIGGER] < MinCover ||
        good_cover[PortUp][FRAME_ECHO_RSP] < MinCover || good_cover[PortUp][FRAME_BEACON] < MinCover ||
        crc_cover < MinCover || cut_cover < MinCover || saturated_cover < MinCover ||
        overtake_cover < MinCover || full_cover < MinCover || packed_cover < MinCover ||
        replace_cover < MinCover || late_reply_cover < MinCover || load_cover < MinCover ||
        drop_cover[SlotBeacon] < MinCover || drop_cover[SlotRequest] < MinCover) begin
      $display("FAIL kq_link_port_tb: coverage below %0d", MinCover);
      errors++;
    end

    if (errors == 0) begin
      $display("PASS kq_link_port_tb (%0d cycles)", cycle);
      $finish;
    end else begin
      $display("FAIL kq_link_port_tb: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
