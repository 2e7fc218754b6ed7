// =============================================================================
// kq_link_tb.sv : three chips on the chip link
// =============================================================================

module kq_link_tb;
  import kq_pkg::*;

  localparam int Chips = 3;
  localparam int Hops = Chips - 1;
  localparam int HistoryDepth = 256;
  localparam int Master = 0;
  localparam int PortUp = 0;
  localparam int PortDown = 1;

  typedef logic [LinkWordWidth-1:0] word_t;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int                               errors;
  int                               cycle;

  // ===========================================================================
  // Chain settings
  // ===========================================================================

  // Hop h joins chip h (DOWN) to chip h + 1 (UP). The DOWN direction has the
  // fixed part, an asymmetry and the UP latency of the receiver; the UP
  // direction has the fixed part and the DOWN latency of chip h.
  int                               hop_fixed    [ Hops];
  int                               hop_asymmetry[ Hops] = '{0, 1};
  logic                             hop_corrupt  [ Hops];
  logic                             up_valid_in  [Chips];
  logic                             down_valid_in[Chips];
  int                               up_latency   [Chips] = '{0, 5, 4};
  int                               down_latency [Chips] = '{3, 6, 0};
  logic                             refuse_load  [Chips];

  // ===========================================================================
  // Chips
  // ===========================================================================

  word_t                            up_tx        [Chips];
  word_t                            down_tx      [Chips];
  word_t                            up_rx        [Chips];
  word_t                            down_rx      [Chips];
  time_t                            now          [Chips];
  logic                             reg_valid    [Chips];
  logic                             reg_write    [Chips];
  logic        [  RegAddrWidth-1:0] reg_addr     [Chips];
  logic        [  RegDataWidth-1:0] reg_wdata    [Chips];
  logic                             reg_ack      [Chips];
  logic                             reg_error    [Chips];
  err_code_e                        reg_code     [Chips];
  logic        [  RegDataWidth-1:0] reg_rdata    [Chips];
  logic        [   NumTriggers-1:0] pin_edge     [Chips];
  logic        [   NumTriggers-1:0] fire         [Chips];
  logic                             mark_broken  [Chips];
  logic                             load_stop    [Chips];
  link_state_e                      state        [Chips];
  logic        [  NumLinkLanes-1:0] lane_valid   [Chips];
  err_code_e                        lane_code    [Chips]              [NumLinkLanes];
  logic        [ErrDetailWidth-1:0] lane_detail  [Chips]              [NumLinkLanes];

  for (genvar c = 0; c < Chips; c++) begin : g_chip
    kq_reg_if regs ();
    kq_align_if align ();
    kq_link_trig_if trig ();
    kq_err_if err[NumLinkLanes] ();

    kq_link u_link (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .link_up_tx_o          (up_tx[c]),
        .link_up_rx_i          (up_rx[c]),
        .link_up_rx_valid_i    (up_valid_in[c]),
        .link_up_rx_latency_i  (LinkRxLatencyWidth'(up_latency[c])),
        .link_down_tx_o        (down_tx[c]),
        .link_down_rx_i        (down_rx[c]),
        .link_down_rx_valid_i  (down_valid_in[c]),
        .link_down_rx_latency_i(LinkRxLatencyWidth'(down_latency[c])),
        .now                   (now[c]),
        .regs                  (regs),
        .align                 (align),
        .trig                  (trig),
        .err                   (err)
    );

    assign regs.valid     = reg_valid[c];
    assign regs.write     = reg_write[c];
    assign regs.addr      = reg_addr[c];
    assign regs.wdata     = reg_wdata[c];
    assign regs.wstrb     = '1;
    assign reg_ack[c]     = regs.ack;
    assign reg_error[c]   = regs.error;
    assign reg_code[c]    = regs.error_code;
    assign reg_rdata[c]   = regs.rdata;

    assign trig.pin_edge  = pin_edge[c];
    assign fire[c]        = trig.fire;
    assign mark_broken[c] = trig.mark_broken;
    assign load_stop[c]   = align.stop;
    assign state[c]       = u_link.state;

    for (genvar k = 0; k < NumLinkLanes; k++) begin : g_lane
      assign lane_valid[c][k]  = err[k].valid;
      assign lane_code[c][k]   = err[k].code;
      assign lane_detail[c][k] = err[k].detail;
    end

    // Time base model: the chips leave reset with different times, and a load
    // in cycle L is judged in L and shows in L + 1.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        now[c]        <= time_t'(1000 * c + 17);
        align.taken   <= 1'b0;
        align.refused <= 1'b0;
      end else begin
        now[c]        <= (align.load && !refuse_load[c]) ? align.load_time : now[c] + 1'b1;
        align.taken   <= align.load && !refuse_load[c];
        align.refused <= align.load && refuse_load[c];
      end
    end
  end

  // ===========================================================================
  // Delay lines
  // ===========================================================================

  word_t down_history[Hops][HistoryDepth];
  word_t up_history  [Hops][HistoryDepth];
  int    down_frame_word[Hops];

  function automatic int down_delay(int h);
    return hop_fixed[h] + hop_asymmetry[h] + up_latency[h+1];
  endfunction

  function automatic int up_delay(int h);
    return hop_fixed[h] + down_latency[h];
  endfunction

  always_ff @(posedge clk) begin
    for (int h = 0; h < Hops; h++) begin
      word_t word;
      word = down_tx[h];
      if (down_frame_word[h] == 0 && word[15:4] == LinkStartMark) begin
        down_frame_word[h] <= 1;
        if (hop_corrupt[h] && word[3:0] == FRAME_TRIGGER) begin
          down_frame_word[h] <= 11;
          hop_corrupt[h]     <= 1'b0;
        end
      end else if (down_frame_word[h] == 14) begin
        word = word ^ 16'h0001;
        down_frame_word[h] <= 0;
      end else if (down_frame_word[h] != 0) begin
        down_frame_word[h] <= (down_frame_word[h] == 5) ? 0 : down_frame_word[h] + 1;
      end
      down_history[h][cycle%HistoryDepth] <= word;
      up_history[h][cycle%HistoryDepth]   <= up_tx[h+1];
    end
    cycle <= rst_n ? cycle + 1 : 0;
  end

  // A frame written by the bench replaces the line words while it is sent.
  logic  up_override       [Chips];
  word_t up_override_word  [Chips];
  logic  down_override     [Chips];
  word_t down_override_word[Chips];

  always_comb begin
    up_rx[Master]    = '0;
    down_rx[Chips-1] = '0;
    for (int h = 0; h < Hops; h++) begin
      up_rx[h+1] = down_history[h][(cycle-down_delay(h)+HistoryDepth)%HistoryDepth];
      down_rx[h] = up_history[h][(cycle-up_delay(h)+HistoryDepth)%HistoryDepth];
    end
    for (int c = 0; c < Chips; c++) begin
      if (up_override[c]) begin
        up_rx[c] = up_override_word[c];
      end
      if (down_override[c]) begin
        down_rx[c] = down_override_word[c];
      end
    end
  end

  // ===========================================================================
  // Monitors
  // ===========================================================================

  typedef struct {
    time_t       at;
    int          lane;
    err_code_e   code;
    logic [15:0] detail;
  } record_t;

  typedef struct {
    int                     at_cycle;
    time_t                  at;
    logic [NumTriggers-1:0] lines;
  } firing_t;

  record_t records             [Chips] [$];
  firing_t firings             [Chips] [$];
  int      marks               [Chips];
  int      stops               [Chips];
  time_t   stop_time           [Chips];
  time_t   last_beacon_event   [Chips];
  time_t   last_trigger_arrival[Chips];

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < Chips; c++) begin
        for (int k = 0; k < NumLinkLanes; k++) begin
          if (lane_valid[c][k]) begin
            records[c].push_back('{now[c] - 1, k, lane_code[c][k], lane_detail[c][k]});
          end
        end
        if (fire[c] != '0) begin
          firings[c].push_back('{cycle, now[c], fire[c]});
        end
        if (mark_broken[c]) begin
          marks[c] <= marks[c] + 1;
        end
        if (load_stop[c]) begin
          stops[c]     <= stops[c] + 1;
          stop_time[c] <= now[c];
        end
      end
    end
  end

  // frames sent by each chip, per port
  typedef struct {
    time_t       at;
    logic [3:0]  frame_type;
    time_t       field;
    logic [15:0] payload;
  } sent_t;

  sent_t sent[Chips][2][$];
  sent_t sending[Chips][2];
  int    sent_word[Chips][2];

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < Chips; c++) begin
        for (int p = 0; p < 2; p++) begin
          word_t word;
          word = p == 0 ? up_tx[c] : down_tx[c];
          if (sent_word[c][p] == 0) begin
            if (word[15:4] == LinkStartMark) begin
              sending[c][p].at         <= now[c];
              sending[c][p].frame_type <= word[3:0];
              sent_word[c][p]          <= 1;
            end
          end else begin
            case (sent_word[c][p])
              1: sending[c][p].field[47:32] <= word;
              2: sending[c][p].field[31:16] <= word;
              3: sending[c][p].field[15:0] <= word;
              4: sending[c][p].payload <= word;
              default: sent[c][p].push_back(sending[c][p]);
            endcase
            sent_word[c][p] <= sent_word[c][p] == 5 ? 0 : sent_word[c][p] + 1;
          end
        end
      end
    end
  end

  function automatic int find_sent(int c, int p, logic [3:0] frame_type, time_t after, int skip);
    foreach (sent[c][p][k]) begin
      if (sent[c][p][k].frame_type == frame_type && sent[c][p][k].at >= after) begin
        if (skip == 0) begin
          return k;
        end
        skip--;
      end
    end
    return -1;
  endfunction

  // good BEACONs at the UP port of each follower, by event cycle
  int up_frame_word[Chips];

  always_ff @(posedge clk) begin
    for (int c = 1; c < Chips; c++) begin
      if (up_valid_in[c] && up_frame_word[c] == 0 && up_rx[c][15:4] == LinkStartMark) begin
        up_frame_word[c] <= 5;
        if (up_rx[c][3:0] == FRAME_BEACON) begin
          last_beacon_event[c] <= now[c] + LLinkCheck;
        end
        if (up_rx[c][3:0] == FRAME_TRIGGER) begin
          last_trigger_arrival[c] <= now[c];
        end
      end else if (up_frame_word[c] != 0) begin
        up_frame_word[c] <= up_frame_word[c] - 1;
      end
    end
  end

  // ===========================================================================
  // Written frames
  // ===========================================================================

  // CRC-16, polynomial 0x1021, initial value 0xffff, most significant bit first
  function automatic word_t frame_crc(word_t words[LinkFrameWords]);
    word_t crc;
    crc = 16'hffff;
    for (int k = 0; k < LinkFrameWords - 1; k++) begin
      for (int b = 15; b >= 0; b--) begin
        crc = (crc[15] ^ words[k][b]) ? ((crc << 1) ^ 16'h1021) : (crc << 1);
      end
    end
    return crc;
  endfunction

  // The frame can start when the receiver's line holds idle words for the
  // frame and two words after it, which the delay line already shows.
  task automatic wait_line_idle(int c, logic up);
    logic idle;
    int   h;
    int   delay;
    h     = up ? c - 1 : c;
    delay = up ? down_delay(h) : up_delay(h);
    idle  = 1'b0;
    while (!idle) begin
      @(negedge clk);
      idle = 1'b1;
      for (int k = 0; k < LinkFrameWords + 2; k++) begin
        int index;
        index = (cycle + k - delay + HistoryDepth) % HistoryDepth;
        if ((up ? down_history[h][index] : up_history[h][index]) != '0) begin
          idle = 1'b0;
        end
      end
      if (up && up_frame_word[c] != 0) begin
        idle = 1'b0;
      end
    end
  endtask

  // The start word is on the receive port in the cycle of the call.
  task automatic drive_frame(int c, logic up, logic [3:0] frame_type, time_t field, word_t payload,
                             logic bad_crc);
    word_t words[LinkFrameWords];
    words[0] = {12'hd5c, frame_type};
    words[1] = field[47:32];
    words[2] = field[31:16];
    words[3] = field[15:0];
    words[4] = payload;
    words[5] = frame_crc(words) ^ (bad_crc ? 16'h0100 : 16'h0000);
    for (int k = 0; k < LinkFrameWords; k++) begin
      if (up) begin
        up_override[c]      = 1'b1;
        up_override_word[c] = words[k];
      end else begin
        down_override[c]      = 1'b1;
        down_override_word[c] = words[k];
      end
      @(negedge clk);
    end
    up_override[c]   = 1'b0;
    down_override[c] = 1'b0;
  endtask

  task automatic send_frame(int c, logic up, logic [3:0] frame_type, time_t field, word_t payload,
                            logic bad_crc, output time_t arrival);
    wait_line_idle(c, up);
    arrival = now[c];
    drive_frame(c, up, frame_type, field, payload, bad_crc);
  endtask

  // ===========================================================================
  // Register access
  // ===========================================================================

  task automatic idle_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // The request is on the bus in cycle C + 1 and the response in C + 2.
  time_t request_time[Chips];

  task automatic access (int c, logic write, logic [7:0] offset, logic [31:0] data,
                         output logic [31:0] rdata, output logic error);
    @(negedge clk);
    request_time[c] = now[c];
    reg_valid[c] = 1'b1;
    reg_write[c] = write;
    reg_addr[c] = RegLinkBase | RegAddrWidth'(offset);
    reg_wdata[c] = data;
    @(negedge clk);
    reg_valid[c] = 1'b0;
    if (!reg_ack[c]) begin
      $display("ERROR: chip %0d: no ack at offset 0x%02x", c, offset);
      errors++;
    end
    rdata = reg_rdata[c];
    error = reg_error[c];
  endtask

  task automatic write_reg(int c, logic [7:0] offset, logic [31:0] data);
    logic [31:0] rdata;
    logic        error;
    access (c, 1'b1, offset, data, rdata, error);
    if (error || rdata != '0) begin
      $display("ERROR: chip %0d: write 0x%0x to 0x%02x refused", c, data, offset);
      errors++;
    end
  endtask

  task automatic read_reg(int c, logic [7:0] offset, output logic [31:0] value);
    logic error;
    access (c, 1'b0, offset, '0, value, error);
    if (error) begin
      $display("ERROR: chip %0d: read of 0x%02x refused", c, offset);
      errors++;
    end
  endtask

  task automatic expect_equal(string what, longint got, longint want);
    if (got != want) begin
      $display("ERROR: %s: got %0d, expected %0d", what, got, want);
      errors++;
    end
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================

  task automatic wait_locked(int c, int limit);
    int waited;
    waited = 0;
    while (state[c] != LINK_LOCKED && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (state[c] != LINK_LOCKED) begin
      $display("ERROR: chip %0d: not LOCKED after %0d cycles", c, limit);
      errors++;
    end
    @(posedge clk);
  endtask

  task automatic check_times_equal(string when);
    @(negedge clk);
    for (int c = 1; c < Chips; c++) begin
      if (now[c] != now[Master]) begin
        $display("ERROR: %s: time of chip %0d is %0d, master %0d", when, c, now[c], now[Master]);
        errors++;
      end
    end
  endtask

  function automatic int count_records(int c, err_code_e code);
    int count;
    count = 0;
    foreach (records[c][k]) begin
      if (records[c][k].code == code) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int find_record(int c, err_code_e code);
    foreach (records[c][k]) begin
      if (records[c][k].code == code) begin
        return k;
      end
    end
    return -1;
  endfunction

  task automatic expect_record(int c, err_code_e code, int lane, longint at, int detail);
    int index;
    index = find_record(c, code);
    if (index < 0) begin
      $display("ERROR: chip %0d: no %s record", c, code.name());
      errors++;
    end else begin
      expect_equal($sformatf("chip %0d %s lane", c, code.name()), records[c][index].lane, lane);
      if (at >= 0) begin
        expect_equal($sformatf("chip %0d %s time", c, code.name()), records[c][index].at, at);
      end
      if (detail >= 0) begin
        expect_equal($sformatf("chip %0d %s detail", c, code.name()), records[c][index].detail,
                     detail);
      end
    end
  endtask

  task automatic show_records();
    for (int c = 0; c < Chips; c++) begin
      foreach (records[c][k]) begin
        $display("chip %0d record at %0d lane %0d %s detail 0x%04x", c, records[c][k].at,
                 records[c][k].lane, records[c][k].code.name(), records[c][k].detail);
      end
    end
  endtask

  task automatic clear_monitors();
    show_records();
    for (int c = 0; c < Chips; c++) begin
      records[c].delete();
      firings[c].delete();
      marks[c] = 0;
      stops[c] = 0;
    end
  endtask

  // Every chip must fire the lines once, in one cycle and at the target.
  task automatic expect_fired(int chips_mask, time_t target, logic [NumTriggers-1:0] lines);
    int master_cycle;
    master_cycle = -1;
    foreach (firings[Master][k]) begin
      if ((firings[Master][k].lines & lines) != '0) begin
        master_cycle = firings[Master][k].at_cycle;
      end
    end
    for (int c = 0; c < Chips; c++) begin
      int count;
      count = 0;
      foreach (firings[c][k]) begin
        if ((firings[c][k].lines & lines) != '0) begin
          count++;
          if (chips_mask[c]) begin
            expect_equal($sformatf("chip %0d fire time", c), firings[c][k].at, target);
            expect_equal($sformatf("chip %0d fire cycle", c), firings[c][k].at_cycle, master_cycle);
            expect_equal($sformatf("chip %0d fire lines", c), firings[c][k].lines, lines);
          end
        end
      end
      expect_equal($sformatf("chip %0d firings of lines %0b", c, lines), count,
                   chips_mask[c] ? 1 : 0);
    end
  endtask

  // ===========================================================================
  // Role and state changes at a waiting frame
  // ===========================================================================

  // The write takes effect in cycle effect (C + L_REG) of the time base of
  // chip c.
  task automatic write_reg_at(int c, logic [7:0] offset, logic [31:0] data, time_t effect);
    @(negedge clk);
    if (now[c] > effect - LReg) begin
      $display("ERROR: chip %0d: write to 0x%02x for cycle %0d placed too late", c, offset, effect);
      errors++;
    end
    while (now[c] < effect - LReg) begin
      @(negedge clk);
    end
    write_reg(c, offset, data);
    expect_equal($sformatf("chip %0d effect of the write to 0x%02x", c, offset),
                 request_time[c] + LReg - 1, effect);
  endtask

  task automatic wait_time(int c, time_t at);
    while (now[c] < at) begin
      @(negedge clk);
    end
  endtask

  // A port of chip c must send idle words from cycle first to cycle last.
  task automatic expect_idle(string what, int c, int p, time_t first, time_t last);
    word_t word;
    while (1) begin
      word = p == PortUp ? up_tx[c] : down_tx[c];
      if (now[c] >= first && now[c] <= last && word != LinkIdleWord) begin
        $display("ERROR: %s: chip %0d port %0d sends %h in cycle %0d", what, c, p, word, now[c]);
        errors++;
      end
      if (now[c] >= last) begin
        break;
      end
      @(negedge clk);
    end
  endtask

  function automatic int count_sent(int c, int p, logic [3:0] frame_type, time_t first,
                                    time_t last);
    int count;
    count = 0;
    foreach (sent[c][p][k]) begin
      if (sent[c][p][k].frame_type == frame_type && sent[c][p][k].at >= first &&
          sent[c][p][k].at <= last) begin
        count++;
      end
    end
    return count;
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================

  logic        [31:0] value;
  string              loss_causes  [    3] = '{"restart", "rx_lost", "timeout"};
  time_t              beacon_start;
  time_t              echo_start;
  logic               refused;
  time_t              edge_time;
  int                 lock_order   [    $];
  link_state_e        last_state   [Chips];
  time_t              state_event  [Chips];

  // State changes of every chip, in order. STATUS shows a change from the
  // cycle after its event cycle.
  always_ff @(posedge clk) begin
    for (int c = 0; c < Chips; c++) begin
      last_state[c] <= state[c];
      if (rst_n && state[c] != last_state[c]) begin
        state_event[c] <= now[c] - 1;
        if (state[c] == LINK_LOCKED) begin
          lock_order.push_back(c);
        end
        $display("%0d: chip %0d %s", cycle, c, state[c].name());
      end
    end
  end

  // ===========================================================================
  // Frames at a state or role change
  // ===========================================================================

  // A frame with event cycle a + L_LINK_CHECK reaches chip 2, which changes
  // state or role in that cycle plus shift. Only a frame ahead of the change
  // meets the old state. Valid that falls ahead of the frame's event cycle
  // cuts the frame, and a master ignores its UP port.
  task automatic prepare_change(string cause);
    wait_locked(2, 5000);
    if (cause == "to_follower") begin
      write_reg(2, RegLinkCtrl, 0);
    end
    // The timeout counts from the last BEACON checked in LOCKED, which comes
    // after the lock.
    if (cause == "timeout") begin
      idle_cycles(300);
      write_reg(1, RegLinkBeaconInterval, 0);
      idle_cycles(80);
    end
    idle_cycles(20);
  endtask

  task automatic make_change(string cause, time_t change);
    if (cause == "restart") begin
      write_reg_at(2, RegLinkCmd, 1, change);
    end else if (cause == "rx_lost") begin
      wait_time(2, change - LLinkValid);
      up_valid_in[2] = 1'b0;
    end else if (cause == "timeout") begin
      write_reg(2, RegLinkBeaconTimeout, 32'(change - last_beacon_event[2]));
    end else if (cause == "to_follower") begin
      write_reg_at(2, RegLinkCtrl, 1, change);
    end else begin
      write_reg_at(2, RegLinkCtrl, 0, change);
    end
  endtask

  task automatic check_change(string what, string cause, time_t change);
    if (cause == "rx_lost") begin
      expect_record(2, ERR_LINK_RX_LOST, LinkLaneLock, change, 0);
    end else if (cause == "timeout") begin
      expect_record(2, ERR_LINK_TIMEOUT, LinkLaneLock, change, 0);
    end
    if (cause != "to_master") begin
      expect_equal({what, ": event cycle"}, state_event[2], change);
    end
  endtask

  task automatic restore_change(string cause);
    if (cause == "rx_lost") begin
      @(negedge clk);
      up_valid_in[2] = 1'b1;
    end else if (cause == "timeout") begin
      write_reg(2, RegLinkBeaconTimeout, 700);
      write_reg(1, RegLinkBeaconInterval, 256);
    end else if (cause == "to_master") begin
      write_reg(2, RegLinkCtrl, 1);
      idle_cycles(LReg);
    end
  endtask

  task automatic trigger_at_change(string cause, int shift);
    logic  [31:0] status;
    logic  [31:0] drops_before;
    logic  [31:0] drops_after;
    logic  [ 7:0] seq;
    time_t        arrival;
    time_t        change;
    time_t        target;
    logic         forwarded;
    logic         unlocked;
    int           fired;
    string        what;

    what = $sformatf("TRIGGER at %s %0d", cause, shift);
    forwarded = shift > 0 && cause != "to_follower";
    unlocked = shift <= 0 && cause != "to_master" && !(cause == "rx_lost" && shift < 0);

    prepare_change(cause);
    read_reg(2, RegLinkStatus, status);
    seq = status[LinkStatusSeqLsb+:8];
    read_reg(2, RegLinkDrops, drops_before);
    clear_monitors();

    wait_line_idle(2, 1'b1);
    arrival = now[2];
    change  = arrival + time_t'(LLinkCheck + shift);
    target  = arrival + 200;
    fork
      drive_frame(2, 1'b1, FRAME_TRIGGER, target, {seq, 8'h01}, 1'b0);
      make_change(cause, change);
    join
    wait_time(2, target + 10);
    $display("%s: TRIGGER at %0d, change in %0d", what, arrival, change);

    // Forward, delivery and drop
    fired = 0;
    foreach (firings[2][k]) begin
      if (firings[2][k].lines == 4'b0001) begin
        fired++;
        expect_equal({what, ": fire time"}, firings[2][k].at, target);
      end
    end
    expect_equal({what, ": forwarded"}, count_sent(2, PortDown, FRAME_TRIGGER, arrival, now[2]),
                 forwarded);
    expect_equal({what, ": delivered"}, fired, forwarded);
    expect_equal({what, ": unlocked records"}, count_records(2, ERR_LINK_UNLOCKED), unlocked);
    if (unlocked) begin
      expect_record(2, ERR_LINK_UNLOCKED, LinkLaneDrop, arrival + LLinkCheck, {4'b0, 4'b0001, seq});
    end
    expect_equal({what, ": gap records"}, count_records(2, ERR_LINK_GAP), 0);
    read_reg(2, RegLinkDrops, drops_after);
    expect_equal({what, ": drops"}, drops_after - drops_before, unlocked);
    check_change(what, cause, change);
    restore_change(cause);
  endtask

  // A good BEACON carries a sequence number five past the expected one, so
  // only a LOCKED follower logs a gap.
  task automatic beacon_at_change(string cause, int shift);
    logic  [31:0] status;
    logic  [31:0] delay;
    logic  [ 7:0] expected;
    logic  [ 7:0] seq;
    time_t        arrival;
    time_t        change;
    logic         gap;
    string        what;

    what = $sformatf("BEACON at %s %0d", cause, shift);
    gap  = shift > 0 && cause != "to_follower";

    prepare_change(cause);
    read_reg(2, RegLinkStatus, status);
    expected = status[LinkStatusSeqLsb+:8];
    seq = expected + 8'd5;
    read_reg(2, RegLinkDelay, delay);
    clear_monitors();

    wait_line_idle(2, 1'b1);
    arrival = now[2];
    change  = arrival + time_t'(LLinkCheck + shift);
    fork
      drive_frame(2, 1'b1, FRAME_BEACON, arrival - time_t'(delay[15:0]), {seq, 8'h00}, 1'b0);
      make_change(cause, change);
    join
    wait_time(2, change + 10);
    $display("%s: BEACON at %0d, change in %0d", what, arrival, change);

    expect_equal({what, ": gap records"}, count_records(2, ERR_LINK_GAP), gap);
    if (gap) begin
      expect_record(2, ERR_LINK_GAP, LinkLaneGap, arrival + LLinkCheck, {seq, expected});
    end
    expect_equal({what, ": BEACON records"}, count_records(2, ERR_LINK_BEACON), 0);
    check_change(what, cause, change);
    restore_change(cause);
  endtask

  // With ECHO_COUNT 1, a good ECHO_RSP in MEASURING takes the delay. The
  // written reply has hold 0, so its RTT is the count of the requester and
  // differs from that of the line. A reply in the event cycle of a fall of
  // valid meets a follower in DOWN and leaves DELAY as it was.
  task automatic reply_at_fall(int shift);
    logic  [31:0] delay_before;
    logic  [31:0] delay_after;
    time_t        request;
    time_t        arrival;
    time_t        change;
    logic         taken;
    int           index;
    string        what;

    what  = $sformatf("ECHO_RSP at rx_lost %0d", shift);
    taken = shift > 0;

    wait_locked(2, 5000);
    write_reg(2, RegLinkEchoCount, 1);
    read_reg(2, RegLinkDelay, delay_before);
    clear_monitors();
    write_reg(2, RegLinkCmd, 1);
    request = now[2];
    index   = -1;
    while (index < 0) begin
      @(negedge clk);
      index = find_sent(2, PortUp, FRAME_ECHO_REQ, request, 0);
    end
    idle_cycles(4);
    wait_line_idle(2, 1'b1);
    arrival = now[2];
    change  = arrival + time_t'(LLinkCheck + shift);
    fork
      drive_frame(2, 1'b1, FRAME_ECHO_RSP, {40'h0, sent[2][PortUp][index].field[7:0]}, '0, 1'b0);
      make_change("rx_lost", change);
    join
    wait_time(2, change + 10);
    $display("%s: ECHO_RSP at %0d, change in %0d", what, arrival, change);

    read_reg(2, RegLinkDelay, delay_after);
    expect_equal({what, ": written RTT equal to that of the line"},
                 longint'(arrival - sent[2][PortUp][index].at) == delay_before[31:16], 0);
    expect_equal({what, ": RTT"}, delay_after[31:16],
                 taken ? longint'(arrival - sent[2][PortUp][index].at) : delay_before[31:16]);
    check_change(what, "rx_lost", change);
    restore_change("rx_lost");
    write_reg(2, RegLinkEchoCount, 2);
  endtask

  function automatic int count_records_at(int c, err_code_e code, time_t at);
    int count;
    count = 0;
    foreach (records[c][k]) begin
      if (records[c][k].code == code && records[c][k].at == at) begin
        count++;
      end
    end
    return count;
  endfunction

  // A restart takes the follower to MEASURING with the count at zero, so a
  // good ECHO_RSP in its event cycle is the first result and takes the delay
  // when ECHO_COUNT is 1. A restart one cycle earlier sends a new request and
  // abandons the one answered, and one a cycle later clears the count after
  // the reply. With ECHO_COUNT 2 a second written reply with the same RTT
  // answers the request sent after the restart.
  task automatic reply_at_restart(int goal, int shift);
    logic  [31:0] delay_before;
    logic  [31:0] delay_after;
    time_t        request;
    time_t        arrival;
    time_t        second_arrival;
    time_t        event_cycle;
    time_t        change;
    time_t        rtt;
    int           index;
    int           second;
    logic         first_taken;
    logic         second_taken;
    string        what;

    what         = $sformatf("ECHO_RSP at restart %0d, ECHO_COUNT %0d", shift, goal);
    first_taken  = goal == 1 && shift >= 0;
    second_taken = goal == 2 && shift == 0;

    wait_locked(2, 5000);
    write_reg(2, RegLinkEchoCount, goal);
    read_reg(2, RegLinkDelay, delay_before);
    clear_monitors();
    write_reg(2, RegLinkCmd, 1);
    request = now[2];
    index   = -1;
    while (index < 0) begin
      @(negedge clk);
      index = find_sent(2, PortUp, FRAME_ECHO_REQ, request, 0);
    end
    idle_cycles(4);
    wait_line_idle(2, 1'b1);
    arrival     = now[2];
    rtt         = arrival - sent[2][PortUp][index].at;
    event_cycle = arrival + LLinkCheck;
    change      = event_cycle + time_t'(shift);
    fork
      drive_frame(2, 1'b1, FRAME_ECHO_RSP, {40'h0, sent[2][PortUp][index].field[7:0]}, '0, 1'b0);
      make_change("restart", change);
    join
    $display("%s: ECHO_RSP at %0d, restart in %0d", what, arrival, change);

    // First reply
    wait_time(2, event_cycle + 1);
    expect_equal({what, ": state after the reply"}, state[2],
                 first_taken ? LINK_ALIGNING : LINK_MEASURING);
    if (shift > 0) begin
      wait_time(2, change + 1);
      expect_equal({what, ": state after the restart"}, state[2], LINK_MEASURING);
    end
    read_reg(2, RegLinkDelay, delay_after);
    expect_equal({what, ": reply dropped"}, count_records_at(2, ERR_LINK_ECHO, event_cycle),
                 shift < 0);
    expect_equal({what, ": written RTT equal to that of the line"}, rtt == delay_before[31:16], 0);
    expect_equal({what, ": RTT"}, delay_after[31:16], first_taken ? rtt : delay_before[31:16]);

    // Request of the restart
    second = -1;
    while (second < 0) begin
      @(negedge clk);
      second = find_sent(2, PortUp, FRAME_ECHO_REQ, change, 0);
    end
    expect_equal({what, ": request start"}, sent[2][PortUp][second].at, change + LLinkPush);
    expect_equal({what, ": request number"}, sent[2][PortUp][second].field[7:0],
                 8'(sent[2][PortUp][index].field[7:0] + 1));

    // Second reply, ahead of the line's own
    if (goal == 2) begin
      wait_time(2, sent[2][PortUp][second].at + rtt);
      wait_line_idle(2, 1'b1);
      second_arrival = now[2];
      drive_frame(2, 1'b1, FRAME_ECHO_RSP, {40'h0, sent[2][PortUp][second].field[7:0]},
                  16'(second_arrival - sent[2][PortUp][second].at - rtt), 1'b0);
      wait_time(2, second_arrival + LLinkCheck + 1);
      $display("%s: second ECHO_RSP at %0d", what, second_arrival);
      expect_equal({what, ": state after the second reply"}, state[2],
                   second_taken ? LINK_ALIGNING : LINK_MEASURING);
      read_reg(2, RegLinkDelay, delay_after);
      expect_equal({what, ": second reply dropped"}, count_records_at(
                   2, ERR_LINK_ECHO, second_arrival + LLinkCheck), 0);
      expect_equal({what, ": RTT after the second reply"}, delay_after[31:16],
                   second_taken ? rtt : delay_before[31:16]);
    end

    // The written RTT is not that of the line, so the follower measures again.
    write_reg(2, RegLinkEchoCount, 2);
    write_reg(2, RegLinkCmd, 1);
    idle_cycles(LReg);
  endtask

  string change_causes[5] = '{"restart", "rx_lost", "timeout", "to_follower", "to_master"};

  initial begin
    errors = 0;
    rst_n  = 1'b0;
    for (int h = 0; h < Hops; h++) begin
      hop_fixed[h] = 4 + int'($urandom_range(20));
    end
    $display("fixed delays %0d and %0d", hop_fixed[0], hop_fixed[1]);
    for (int c = 0; c < Chips; c++) begin
      reg_valid[c]     = 1'b0;
      reg_write[c]     = 1'b0;
      reg_addr[c]      = '0;
      reg_wdata[c]     = '0;
      pin_edge[c]      = '0;
      refuse_load[c]   = 1'b0;
      up_valid_in[c]   = c != Master;
      down_valid_in[c] = c != Chips - 1;
      marks[c]         = 0;
      up_override[c]   = 1'b0;
      down_override[c] = 1'b0;
      sent_word[c][0]  = 0;
      sent_word[c][1]  = 0;
      stops[c]         = 0;
      up_frame_word[c] = 0;
    end
    for (int h = 0; h < Hops; h++) begin
      hop_corrupt[h]     = 1'b0;
      down_frame_word[h] = 0;
    end
    idle_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
    idle_cycles(2);

    // -------------------------------------------------------------------------
    // Reset values and refusals
    // -------------------------------------------------------------------------

    read_reg(1, RegLinkStatus, value);
    expect_equal("STATUS after reset", value, 32'h1b);
    read_reg(1, RegLinkTrigLatency, value);
    expect_equal("TRIG_LATENCY after reset", value, LinkTrigLatencyReset);
    access (Master, 1'b1, RegLinkTrigLatency, LLinkMin - 1, value, refused);
    expect_equal("TRIG_LATENCY below L_LINK_MIN refused", refused, 1);
    expect_equal("refusal code", reg_code[Master] == ERR_REG_VALUE, 1);
    access (Master, 1'b1, RegLinkBeaconInterval, LinkIntervalMin - 1, value, refused);
    expect_equal("BEACON_INTERVAL 255 refused", refused, 1);
    access (Master, 1'b1, RegLinkEchoInterval, 100, value, refused);
    expect_equal("ECHO_INTERVAL 100 refused", refused, 1);
    access (Master, 1'b1, RegLinkBeaconTimeout, 0, value, refused);
    expect_equal("BEACON_TIMEOUT 0 refused", refused, 1);
    read_reg(Master, RegLinkTrigLatency, value);
    expect_equal("TRIG_LATENCY kept", value, LinkTrigLatencyReset);

    // -------------------------------------------------------------------------
    // Lock from reset
    // -------------------------------------------------------------------------

    $display("lock from reset");
    write_reg(2, RegLinkTrim, 1);
    for (int c = 0; c < Chips; c++) begin
      write_reg(c, RegLinkBeaconInterval, 256);
      if (c == Master) begin
        beacon_start = request_time[c] + LReg - 1;
      end
    end
    refuse_load[1] = 1'b1;
    for (int c = 1; c < Chips; c++) begin
      write_reg(c, RegLinkEchoInterval, 256);
      write_reg(c, RegLinkEchoCount, 2);
      write_reg(c, RegLinkCtrl, 1);
      if (c == 1) begin
        echo_start = request_time[c] + LReg - 1;
      end
    end

    // BEACON and ECHO_REQ cadence, each from the cycle C + L_REG of its write
    idle_cycles(600);
    for (int k = 0; k < 2; k++) begin
      int index;
      index = find_sent(Master, 1, FRAME_BEACON, beacon_start, k);
      expect_equal($sformatf("master BEACON %0d found", k), index >= 0, 1);
      if (index >= 0) begin
        expect_equal($sformatf("master BEACON %0d start", k), sent[Master][1][index].at,
                     beacon_start + LLinkPush + 256 * k);
        expect_equal($sformatf("master BEACON %0d field", k), sent[Master][1][index].field,
                     sent[Master][1][index].at);
      end
      index = find_sent(1, 0, FRAME_ECHO_REQ, echo_start, k);
      expect_equal($sformatf("chip 1 ECHO_REQ %0d found", k), index >= 0, 1);
      if (index >= 0) begin
        expect_equal($sformatf("chip 1 ECHO_REQ %0d start", k), sent[1][0][index].at,
                     echo_start + LLinkPush + 256 * k);
        expect_equal($sformatf("chip 1 ECHO_REQ %0d number", k), sent[1][0][index].field[7:0], k);
      end
    end

    // a refused load leaves the follower in ALIGNING for the next BEACON
    while (state[1] != LINK_ALIGNING) begin
      @(posedge clk);
    end
    idle_cycles(600);
    expect_equal("chip 1 in ALIGNING while its loads are refused", state[1], LINK_ALIGNING);
    refuse_load[1] = 1'b0;
    wait_locked(1, 5000);
    wait_locked(2, 5000);
    expect_equal("first chip to lock", lock_order.size() > 0 ? lock_order[0] : -1, 1);
    expect_equal("second chip to lock", lock_order.size() > 1 ? lock_order[1] : -1, 2);
    check_times_equal("after lock");

    // D = floor((RTT - r_up - r_down) / 2) + r_up + TRIM
    read_reg(1, RegLinkDelay, value);
    expect_equal("chip 1 delay", value[15:0], hop_fixed[0] + up_latency[1]);
    expect_equal("chip 1 RTT", value[31:16],
                 2 * hop_fixed[0] + up_latency[1] + down_latency[Master]);
    read_reg(1, RegLinkRxLatency, value);
    expect_equal("chip 1 latencies", value[15:0], 16'h0305);
    read_reg(1, RegLinkStatus, value);
    expect_equal("chip 1 odd", value[LinkStatusOddLsb], 0);
    read_reg(2, RegLinkDelay, value);
    expect_equal("chip 2 delay", value[15:0], hop_fixed[1] + up_latency[2] + 1);
    expect_equal("chip 2 RTT", value[31:16],
                 2 * hop_fixed[1] + 1 + up_latency[2] + down_latency[1]);
    read_reg(2, RegLinkStatus, value);
    expect_equal("chip 2 odd", value[LinkStatusOddLsb], 1);
    expect_equal("chip 2 state", value[1:0], LINK_LOCKED);
    expect_equal("chip 2 UP valid", value[LinkStatusUpValidLsb], 1);
    for (int c = 0; c < Chips; c++) begin
      expect_equal($sformatf("chip %0d records during lock", c), records[c].size(), 0);
    end

    // -------------------------------------------------------------------------
    // TRIM while LOCKED
    // -------------------------------------------------------------------------

    // The equal results that keep coming in LOCKED must not take the delay
    // again, so a new TRIM stays out of DELAY until the next measurement.
    $display("trim while locked");
    write_reg(1, RegLinkTrim, 5);
    idle_cycles(900);
    read_reg(1, RegLinkDelay, value);
    expect_equal("chip 1 delay after a TRIM write in LOCKED", value[15:0],
                 hop_fixed[0] + up_latency[1]);
    expect_equal("chip 1 state after a TRIM write", state[1], LINK_LOCKED);
    expect_equal("chip 1 records after a TRIM write", records[1].size(), 0);
    write_reg(1, RegLinkTrim, 0);
    check_times_equal("after a TRIM write");

    // -------------------------------------------------------------------------
    // Link triggers
    // -------------------------------------------------------------------------

    $display("link triggers");
    clear_monitors();
    edge_time = now[Master] + 3;
    write_reg(Master, RegLinkTrigger, 32'b0101);
    idle_cycles(300);
    expect_fired(3'b111, edge_time + LinkTrigLatencyReset, 4'b0101);
    read_reg(Master, RegLinkStatus, value);
    expect_equal("master sequence number", value[LinkStatusSeqLsb+:8], 1);
    read_reg(2, RegLinkStatus, value);
    expect_equal("chip 2 expected number", value[LinkStatusSeqLsb+:8], 1);

    // pin edges in two cycles in a row make two triggers
    clear_monitors();
    @(negedge clk);
    edge_time = now[Master] - 1;
    pin_edge[Master] = 4'b0010;
    @(negedge clk);
    pin_edge[Master] = 4'b1000;
    @(negedge clk);
    pin_edge[Master] = 4'b0000;
    idle_cycles(300);
    expect_fired(3'b111, edge_time + LinkTrigLatencyReset, 4'b0010);
    expect_fired(3'b111, edge_time + 1 + LinkTrigLatencyReset, 4'b1000);
    foreach (records[c]) begin
      expect_equal($sformatf("chip %0d records after triggers", c), records[c].size(), 0);
    end

    // a third edge in a row finds the DOWN trigger queue full
    clear_monitors();
    @(negedge clk);
    edge_time = now[Master] - 1;
    pin_edge[Master] = 4'b0001;
    @(negedge clk);
    pin_edge[Master] = 4'b0010;
    @(negedge clk);
    pin_edge[Master] = 4'b0100;
    @(negedge clk);
    pin_edge[Master] = 4'b0000;
    idle_cycles(300);
    expect_fired(3'b111, edge_time + LinkTrigLatencyReset, 4'b0001);
    expect_fired(3'b111, edge_time + 1 + LinkTrigLatencyReset, 4'b0010);
    expect_fired(3'b000, 0, 4'b0100);
    expect_record(Master, ERR_LINK_TX_FULL, LinkLaneTx, edge_time + 2 + LLinkEdge, 16'h0400);
    expect_equal("master records", records[Master].size(), 1);
    read_reg(Master, RegLinkDrops, value);
    expect_equal("master drops", value, 1);
    read_reg(Master, RegLinkStatus, value);
    expect_equal("master sequence number after the drop", value[LinkStatusSeqLsb+:8], 5);
    for (int c = 1; c < Chips; c++) begin
      expect_equal($sformatf("chip %0d records after the drop", c), records[c].size(), 0);
    end

    // a fifth trigger within L_LINK finds the master's event queue full
    begin
      time_t edges[5];
      clear_monitors();
      for (int k = 0; k < 5; k++) begin
        edges[k] = now[Master] + 3;
        write_reg(Master, RegLinkTrigger, 32'(1 << (k % NumTriggers)));
        idle_cycles(20);
      end
      idle_cycles(300);
      foreach (firings[c]) begin
        expect_equal($sformatf("chip %0d firings of a full queue", c), firings[c].size(), 4);
        foreach (firings[c][k]) begin
          if (k < 4) begin
            expect_equal($sformatf("chip %0d firing %0d", c, k), firings[c][k].at,
                         edges[k] + LinkTrigLatencyReset);
          end
        end
      end
      expect_record(Master, ERR_LINK_TX_FULL, LinkLaneTx, edges[4] + LLinkEdge, 16'h0100);
      read_reg(Master, RegLinkDrops, value);
      expect_equal("master drops with a full event queue", value, 2);
    end

    // a follower ignores its pin edges
    clear_monitors();
    @(negedge clk);
    pin_edge[1] = 4'b0001;
    @(negedge clk);
    pin_edge[1] = 4'b0000;
    idle_cycles(300);
    expect_fired(3'b000, 0, 4'b0001);

    // -------------------------------------------------------------------------
    // Gap
    // -------------------------------------------------------------------------

    $display("gap");
    clear_monitors();
    hop_corrupt[1] = 1'b1;
    edge_time = now[Master] + 3;
    write_reg(Master, RegLinkTrigger, 32'b0001);
    idle_cycles(30);
    write_reg(Master, RegLinkTrigger, 32'b0100);
    idle_cycles(300);
    expect_fired(3'b011, edge_time + LinkTrigLatencyReset, 4'b0001);
    expect_record(2, ERR_LINK_CRC, LinkLaneUpRx, -1, 0);
    expect_record(2, ERR_LINK_GAP, LinkLaneGap, -1, {8'd10, 8'd9});
    expect_equal("chip 2 gap records", count_records(2, ERR_LINK_GAP), 1);
    expect_equal("chip 2 marks", marks[2] >= 1, 1);
    expect_equal("chip 1 records", records[1].size(), 0);
    read_reg(2, RegLinkCrcErrors, value);
    expect_equal("chip 2 CRC errors", value, 1);
    write_reg(2, RegLinkCrcErrors, 0);
    read_reg(2, RegLinkCrcErrors, value);
    expect_equal("chip 2 CRC errors cleared", value, 0);

    // -------------------------------------------------------------------------
    // Late triggers
    // -------------------------------------------------------------------------

    $display("late trigger");
    clear_monitors();
    write_reg(Master, RegLinkTrigLatency, LLinkMin);
    edge_time = now[Master] + 3;
    write_reg(Master, RegLinkTrigger, 32'b0010);
    idle_cycles(100);
    expect_fired(3'b001, edge_time + LLinkMin, 4'b0010);
    expect_record(1, ERR_LINK_LATE, LinkLaneDrop, -1, {4'b0, 4'b0010, 8'd11});
    expect_record(2, ERR_LINK_LATE, LinkLaneDrop, -1, {4'b0, 4'b0010, 8'd11});
    expect_equal("chip 1 marks", marks[1], 1);
    read_reg(1, RegLinkDrops, value);
    expect_equal("chip 1 drops", value, 1);
    write_reg(Master, RegLinkTrigLatency, LinkTrigLatencyReset);

    // -------------------------------------------------------------------------
    // Late limit
    // -------------------------------------------------------------------------

    // T - t_a runs from L_LINK_DELIVER - 3 to L_LINK_DELIVER + 3 on chip 1, and
    // each follower is judged on the arrival seen at its UP port.
    $display("late limit");
    for (int extra = -3; extra <= 3; extra++) begin
      int latency;
      latency = LLinkTx + down_delay(0) + LLinkDeliver + extra;
      clear_monitors();
      write_reg(Master, RegLinkTrigLatency, latency);
      edge_time = now[Master] + 3;
      write_reg(Master, RegLinkTrigger, 32'b1000);
      idle_cycles(120);
      for (int c = 1; c < Chips; c++) begin
        longint lead;
        lead = longint'(edge_time + latency) - longint'(last_trigger_arrival[c]);
        $display("chip %0d lead %0d", c, lead);
        expect_equal($sformatf("chip %0d late records at lead %0d", c, lead), count_records(
                     c, ERR_LINK_LATE), lead < LLinkDeliver ? 1 : 0);
        expect_equal($sformatf("chip %0d firings at lead %0d", c, lead), firings[c].size(),
                     lead < LLinkDeliver ? 0 : 1);
        if (firings[c].size() == 1) begin
          expect_equal($sformatf("chip %0d fire time", c), firings[c][0].at, edge_time + latency);
        end
      end
      expect_equal("master firings", firings[Master].size(), 1);
      if (firings[Master].size() == 1) begin
        expect_equal("master fire time", firings[Master][0].at, edge_time + latency);
      end
    end
    write_reg(Master, RegLinkTrigLatency, LinkTrigLatencyReset);

    // -------------------------------------------------------------------------
    // Frames a port does not expect
    // -------------------------------------------------------------------------

    $display("unexpected frames");
    clear_monitors();
    send_frame(1, 1'b1, FRAME_ECHO_REQ, 48'h12, '0, 1'b0, edge_time);
    idle_cycles(20);
    expect_record(1, ERR_LINK_FRAME, LinkLaneUpRx, edge_time + LLinkCheck, 16'h0002);
    clear_monitors();
    send_frame(1, 1'b1, FRAME_ECHO_RSP, 48'h0305ee, 16'h0010, 1'b0, edge_time);
    idle_cycles(20);
    expect_record(1, ERR_LINK_ECHO, LinkLaneUpRx, edge_time + LLinkCheck, 16'h00ee);
    clear_monitors();
    send_frame(1, 1'b1, FRAME_ECHO_RSP, 48'h0305ee, 16'hffff, 1'b0, edge_time);
    idle_cycles(20);
    expect_record(1, ERR_LINK_ECHO, LinkLaneUpRx, edge_time + LLinkCheck, 16'h01ee);
    clear_monitors();
    send_frame(Master, 1'b0, FRAME_BEACON, 48'h1234, '0, 1'b0, edge_time);
    idle_cycles(20);
    expect_record(Master, ERR_LINK_FRAME, LinkLaneDownRx, edge_time + LLinkCheck, 16'h0101);
    clear_monitors();
    send_frame(Master, 1'b0, FRAME_ECHO_REQ, 48'h34, '0, 1'b1, edge_time);
    idle_cycles(20);
    expect_record(Master, ERR_LINK_CRC, LinkLaneDownRx, edge_time + LLinkCheck, 16'h0001);
    read_reg(Master, RegLinkCrcErrors, value);
    expect_equal("master DOWN CRC errors", value, 32'h0001_0000);
    for (int c = 1; c < Chips; c++) begin
      expect_equal($sformatf("chip %0d state after written frames", c), state[c], LINK_LOCKED);
    end

    // -------------------------------------------------------------------------
    // Relock with a new receive latency
    // -------------------------------------------------------------------------

    $display("relock");
    clear_monitors();
    @(negedge clk);
    edge_time = now[2];
    up_valid_in[2] = 1'b0;
    idle_cycles(20);
    @(negedge clk);
    up_latency[2]  = 9;
    up_valid_in[2] = 1'b1;
    wait_locked(2, 5000);
    expect_record(2, ERR_LINK_RX_LOST, LinkLaneLock, edge_time + LLinkValid, 0);
    expect_equal("chip 2 marks on loss", marks[2], 1);
    read_reg(2, RegLinkDelay, value);
    expect_equal("chip 2 delay after relock", value[15:0], hop_fixed[1] + 9 + 1);
    check_times_equal("after relock");

    // -------------------------------------------------------------------------
    // Beacon timeout and stop
    // -------------------------------------------------------------------------

    $display("beacon timeout");
    clear_monitors();
    write_reg(1, RegLinkBeaconTimeout, 600);
    write_reg(2, RegLinkBeaconTimeout, 700);
    write_reg(1, RegLinkCtrl, 3);
    write_reg(Master, RegLinkBeaconInterval, 0);
    idle_cycles(1600);
    expect_record(1, ERR_LINK_TIMEOUT, LinkLaneLock, last_beacon_event[1] + 600, 0);
    expect_record(1, ERR_LINK_STOP, LinkLaneStop, last_beacon_event[1] + 600, 0);
    expect_equal("chip 1 stops", stops[1], 1);
    expect_equal("chip 1 stop cycle", stop_time[1], last_beacon_event[1] + 600 + 1);
    expect_record(2, ERR_LINK_TIMEOUT, LinkLaneLock, last_beacon_event[2] + 700, 0);
    expect_equal("chip 2 stop records", count_records(2, ERR_LINK_STOP), 0);
    expect_equal("chip 2 stops", stops[2], 0);
    expect_equal("chip 1 not LOCKED", state[1] != LINK_LOCKED, 1);

    // an unlocked follower drops a trigger
    clear_monitors();
    edge_time = now[Master] + 3;
    write_reg(Master, RegLinkTrigger, 32'b0001);
    idle_cycles(300);
    expect_fired(3'b001, edge_time + LinkTrigLatencyReset, 4'b0001);
    expect_record(1, ERR_LINK_UNLOCKED, LinkLaneDrop, -1, {4'b0, 4'b0001, 8'd19});

    // -------------------------------------------------------------------------
    // Restart
    // -------------------------------------------------------------------------

    $display("restart");
    write_reg(Master, RegLinkBeaconInterval, 256);
    wait_locked(1, 5000);
    wait_locked(2, 5000);
    check_times_equal("after timeout");
    clear_monitors();
    read_reg(1, RegLinkDelay, value);
    write_reg(1, RegLinkCmd, 1);
    idle_cycles(2);
    @(negedge clk);
    expect_equal("chip 1 state after restart", state[1], LINK_MEASURING);
    read_reg(1, RegLinkDelay, value);
    expect_equal("chip 1 delay kept", value[15:0], hop_fixed[0] + up_latency[1]);
    expect_equal("chip 1 marks on restart", marks[1], 1);
    expect_equal("chip 1 records on restart", records[1].size(), 0);
    expect_equal("chip 1 stops on restart", stops[1], 0);
    write_reg(Master, RegLinkCmd, 1);
    expect_equal("master state after restart", state[Master], LINK_LOCKED);
    wait_locked(1, 5000);
    check_times_equal("after restart");

    // -------------------------------------------------------------------------
    // BEACON off its cycle
    // -------------------------------------------------------------------------

    // Echo requests are spaced out, so the next BEACON finds the longer hop
    // before an echo result does.
    $display("beacon off its cycle");
    write_reg(1, RegLinkEchoInterval, 65535);
    idle_cycles(200);
    expect_equal("chip 2 gaps after the restart of chip 1", count_records(2, ERR_LINK_GAP), 0);
    clear_monitors();
    hop_asymmetry[0] = 2;
    idle_cycles(600);
    expect_record(1, ERR_LINK_BEACON, LinkLaneLock, -1, 2);
    expect_equal("chip 1 RTT records", count_records(1, ERR_LINK_RTT), 0);
    expect_equal("chip 1 marks after a late BEACON", marks[1], 1);
    show_records();

    // -------------------------------------------------------------------------
    // Room after the last word of a TRIGGER
    // -------------------------------------------------------------------------

    // Two edges in a row fill the DOWN trigger queue, and a third edge is
    // judged in each cycle around the one in which the last word of the first
    // frame is on the line. It may only be taken from the cycle after.
    $display("trigger queue room");
    begin
      int accepted;
      int refused_count;
      accepted      = 0;
      refused_count = 0;
      for (int spacing = 6; spacing <= 11; spacing++) begin
        int    index;
        time_t decision;
        time_t last_word_time;
        logic  room;
        int    third_firings;
        clear_monitors();
        @(negedge clk);
        edge_time = now[Master] - 1;
        for (int k = 0; k <= spacing; k++) begin
          pin_edge[Master] = k == 0 ? 4'b0001 : k == 1 ? 4'b0010 : k == spacing ? 4'b0100 : 4'b0000;
          @(negedge clk);
        end
        pin_edge[Master] = 4'b0000;
        idle_cycles(300);

        index = find_sent(Master, 1, FRAME_TRIGGER, edge_time, 0);
        expect_equal($sformatf("first TRIGGER at spacing %0d found", spacing), index >= 0, 1);
        if (index >= 0) begin
          last_word_time = sent[Master][1][index].at + LinkFrameWords - 1;
          decision       = edge_time + spacing + LLinkEdge;
          room           = decision > last_word_time;
          third_firings  = 0;
          foreach (firings[Master][k]) begin
            if (firings[Master][k].lines == 4'b0100) begin
              third_firings++;
              expect_equal($sformatf("third trigger fire time at spacing %0d", spacing),
                           firings[Master][k].at, edge_time + spacing + LinkTrigLatencyReset);
            end
          end
          $display("spacing %0d: decision %0d, last word %0d, room %0d", spacing, decision,
                   last_word_time, room);
          expect_equal($sformatf("third trigger firings at spacing %0d", spacing), third_firings,
                       room ? 1 : 0);
          expect_equal($sformatf("master TX_FULL records at spacing %0d", spacing), count_records(
                       Master, ERR_LINK_TX_FULL), room ? 0 : 1);
          if (room) begin
            accepted++;
          end else begin
            expect_record(Master, ERR_LINK_TX_FULL, LinkLaneTx, decision, 16'h0400);
            refused_count++;
          end
        end
      end
      expect_equal("third triggers taken in the sweep", accepted > 0, 1);
      expect_equal("third triggers refused in the sweep", refused_count > 0, 1);
    end

    // -------------------------------------------------------------------------
    // Gap found by a BEACON
    // -------------------------------------------------------------------------

    // A lost TRIGGER with no TRIGGER after it is found by the next BEACON.
    $display("gap found by a BEACON");
    write_reg(1, RegLinkEchoInterval, 256);
    wait_locked(1, 5000);
    wait_locked(2, 5000);
    clear_monitors();
    hop_corrupt[1] = 1'b1;
    write_reg(Master, RegLinkTrigger, 32'b0001);
    idle_cycles(600);
    expect_record(2, ERR_LINK_CRC, LinkLaneUpRx, -1, 0);
    expect_equal("chip 2 gap records from a BEACON", count_records(2, ERR_LINK_GAP), 1);
    expect_equal("chip 2 marks after a BEACON gap", marks[2] >= 1, 1);
    expect_equal("chip 2 state after a BEACON gap", state[2], LINK_LOCKED);

    // -------------------------------------------------------------------------
    // Echo result change in LOCKED
    // -------------------------------------------------------------------------

    // A larger DOWN receive latency on chip 1 lengthens the UP line of the
    // second hop and changes RTT and r_down by 2, so D stays where it was.
    // Chip 1 still carries the asymmetry of the first hop, so chip 2 is
    // compared with chip 1.
    $display("echo result change");
    read_reg(2, RegLinkDelay, value);
    begin
      logic [31:0] delay_before;
      delay_before = value;
      clear_monitors();
      down_latency[1] = down_latency[1] + 2;
      idle_cycles(600);
      expect_equal("chip 2 RTT records", count_records(2, ERR_LINK_RTT) >= 1, 1);
      wait_locked(2, 5000);
      read_reg(2, RegLinkDelay, value);
      expect_equal("chip 2 delay after an RTT change", value[15:0], delay_before[15:0]);
      expect_equal("chip 2 RTT after an RTT change", value[31:16], delay_before[31:16] + 2);
      @(negedge clk);
      expect_equal("chip 2 time against chip 1 after an RTT change", now[2], now[1]);
    end

    // -------------------------------------------------------------------------
    // Restart without UP valid and the largest ECHO_COUNT
    // -------------------------------------------------------------------------

    // The count of equal results stops at 15 and stays there in LOCKED.
    $display("restart without UP valid");
    clear_monitors();
    @(negedge clk);
    up_valid_in[2] = 1'b0;
    idle_cycles(20);
    write_reg(2, RegLinkEchoCount, 15);
    write_reg(2, RegLinkCmd, 1);
    idle_cycles(4);
    expect_equal("chip 2 state after a restart without UP valid", state[2], LINK_DOWN);
    @(negedge clk);
    up_valid_in[2] = 1'b1;
    wait_locked(2, 8000);
    idle_cycles(600);
    read_reg(2, RegLinkDelay, value);
    expect_equal("chip 2 delay after 15 equal results", value[15:0],
                 hop_fixed[1] + up_latency[2] + 1);
    expect_equal("chip 2 state after 15 equal results", state[2], LINK_LOCKED);
    expect_equal("chip 2 RTT records after 15 equal results", count_records(2, ERR_LINK_RTT), 0);

    // -------------------------------------------------------------------------
    // BEACON waiting at a lock loss
    // -------------------------------------------------------------------------

    // Chip 2 sends only BEACONs on DOWN. The BEACON of interval point p is
    // ready in p + L_LINK_PUSH, and the follower leaves LOCKED in p + 1 or
    // p + 2 by a restart, a fall of UP valid or a BEACON timeout. The BEACON
    // must not go out, and the port stays idle.
    $display("BEACON at a lock loss");
    write_reg(2, RegLinkEchoCount, 2);
    foreach (loss_causes[cause]) begin
      for (int offset = 1; offset <= LLinkPush; offset++) begin
        time_t first;
        time_t point;
        time_t change;
        string what;
        what = $sformatf("%s in p + %0d", loss_causes[cause], offset);
        wait_locked(2, 5000);
        idle_cycles(20);
        clear_monitors();
        if (loss_causes[cause] == "timeout") begin
          // The timeout counts from the last BEACON checked in LOCKED. Chip 1
          // then stops its BEACONs, so that the timeout of chip 2 (700
          // cycles) falls on p + offset.
          idle_cycles(300);
          write_reg(1, RegLinkBeaconInterval, 0);
          idle_cycles(80);
          change = last_beacon_event[2] + 700;
          point  = change - offset;
          first  = point - 300;
          write_reg_at(2, RegLinkBeaconInterval, 300, first);
        end else begin
          write_reg(2, RegLinkBeaconInterval, 300);
          first  = request_time[2] + LReg - 1;
          point  = first + 300;
          change = point + offset;
          if (loss_causes[cause] == "restart") begin
            write_reg_at(2, RegLinkCmd, 1, change);
          end else begin
            wait_time(2, change - LLinkValid);
            up_valid_in[2] = 1'b0;
          end
        end
        expect_idle(what, 2, PortDown, change, point + LLinkPush + LinkFrameWords);
        idle_cycles(4);
        expect_equal({what, ": event cycle"}, state_event[2], change);
        expect_equal({what, ": state"}, state[2] == LINK_LOCKED, 0);
        expect_equal({what, ": BEACON of the interval write"}, count_sent(
                     2, PortDown, FRAME_BEACON, first + LLinkPush, first + LLinkPush), 1);
        expect_equal({what, ": BEACONs after the loss"}, count_sent(
                     2, PortDown, FRAME_BEACON, change, now[2]), 0);
        if (loss_causes[cause] == "timeout") begin
          expect_record(2, ERR_LINK_TIMEOUT, LinkLaneLock, change, 0);
          write_reg(1, RegLinkBeaconInterval, 256);
        end
        @(negedge clk);
        up_valid_in[2] = 1'b1;
      end
    end

    // A master made a follower leaves LOCKED. Its DOWN port also answers the
    // requests of chip 1, so only its BEACONs are checked.
    $display("BEACON at the change to follower");
    for (int offset = 1; offset <= LLinkPush; offset++) begin
      time_t first;
      time_t point;
      time_t change;
      wait_locked(1, 5000);
      wait_locked(2, 5000);
      idle_cycles(20);
      clear_monitors();
      write_reg(Master, RegLinkBeaconInterval, 300);
      first  = request_time[Master] + LReg - 1;
      point  = first + 300;
      change = point + offset;
      write_reg_at(Master, RegLinkCtrl, 1, change);
      wait_time(Master, point + LLinkPush + LinkFrameWords);
      expect_equal($sformatf("master made a follower in p + %0d: event cycle", offset),
                   state_event[Master], change);
      expect_equal($sformatf("master made a follower in p + %0d: BEACON of the write", offset),
                   count_sent(Master, PortDown, FRAME_BEACON, first + LLinkPush, change - 1), 1);
      expect_equal($sformatf("master made a follower in p + %0d: BEACONs after", offset),
                   count_sent(Master, PortDown, FRAME_BEACON, change, now[Master]), 0);
      write_reg(Master, RegLinkCtrl, 0);
      write_reg(Master, RegLinkBeaconInterval, 256);
    end

    // -------------------------------------------------------------------------
    // ECHO_REQ waiting at the change to master
    // -------------------------------------------------------------------------

    // Chip 2 measures without reaching ECHO_COUNT and sends only ECHO_REQs on
    // UP. The request of interval point q is ready in q + L_LINK_PUSH, and the
    // chip becomes master in q + 1 or q + 2. The request must not go out, and
    // the UP port of the master stays idle.
    $display("ECHO_REQ at the change to master");
    write_reg(2, RegLinkEchoCount, 15);
    for (int offset = 1; offset <= LLinkPush; offset++) begin
      time_t first;
      time_t point;
      time_t change;
      string what;
      what = $sformatf("master in q + %0d", offset);
      clear_monitors();
      write_reg(2, RegLinkCmd, 1);
      idle_cycles(100);
      expect_equal({what, ": measuring"}, state[2], LINK_MEASURING);
      write_reg(2, RegLinkEchoInterval, 256);
      first  = request_time[2] + LReg - 1;
      point  = first + 256;
      change = point + offset;
      write_reg_at(2, RegLinkCtrl, 0, change);
      expect_idle(what, 2, PortUp, change, point + LLinkPush + LinkFrameWords);
      idle_cycles(4);
      expect_equal({what, ": event cycle"}, state_event[2], change);
      expect_equal({what, ": state"}, state[2], LINK_LOCKED);
      expect_equal({what, ": ECHO_REQ of the interval write"}, count_sent(
                   2, PortUp, FRAME_ECHO_REQ, first + LLinkPush, first + LLinkPush), 1);
      expect_equal({what, ": ECHO_REQs after the change"}, count_sent(
                   2, PortUp, FRAME_ECHO_REQ, change, now[2]), 0);
      write_reg(2, RegLinkCtrl, 1);
    end
    write_reg(2, RegLinkEchoCount, 2);
    wait_locked(2, 5000);
    @(negedge clk);
    expect_equal("chip 2 time against chip 1 after the role changes", now[2], now[1]);

    // -------------------------------------------------------------------------
    // Frames at a state or role change
    // -------------------------------------------------------------------------

    $display("TRIGGER at a lock loss");
    foreach (change_causes[cause]) begin
      for (int shift = -1; shift <= 1; shift++) begin
        trigger_at_change(change_causes[cause], shift);
      end
    end

    // A BEACON and a timeout never share an event cycle, because a good
    // BEACON holds the timeout off.
    $display("BEACON at a state or role change");
    foreach (change_causes[cause]) begin
      if (change_causes[cause] != "timeout") begin
        for (int shift = 0; shift <= 1; shift++) begin
          beacon_at_change(change_causes[cause], shift);
        end
      end
    end

    $display("ECHO_RSP at a fall of UP valid");
    for (int shift = 0; shift <= 1; shift++) begin
      reply_at_fall(shift);
    end

    $display("ECHO_RSP at a restart");
    for (int goal = 1; goal <= 2; goal++) begin
      for (int shift = -1; shift <= 1; shift++) begin
        reply_at_restart(goal, shift);
      end
    end
    wait_locked(2, 5000);
    @(negedge clk);
    expect_equal("chip 2 time against chip 1 after the changes", now[2], now[1]);

    // -------------------------------------------------------------------------
    // Unmapped offset
    // -------------------------------------------------------------------------

    // The link does not answer an offset past DROPS, so the host can report it.
    @(negedge clk);
    reg_valid[1] = 1'b1;
    reg_write[1] = 1'b0;
    reg_addr[1]  = RegLinkBase | RegAddrWidth'(RegLinkDrops + 8'h04);
    @(negedge clk);
    reg_valid[1] = 1'b0;
    expect_equal("ack of an unmapped link offset", reg_ack[1], 0);

    // -------------------------------------------------------------------------
    // End
    // -------------------------------------------------------------------------

    idle_cycles(10);
    if (errors == 0) begin
      $display("PASS kq_link_tb");
      $finish;
    end else begin
      $fatal(1, "FAIL kq_link_tb: %0d errors", errors);
    end
  end

  initial begin
    #10000000;
    $fatal(1, "FAIL kq_link_tb: time-out");
  end

endmodule
