// =============================================================================
// kq_issue_tb.sv : start timing, waits, barrier and halts of kq_issue
// =============================================================================

module kq_issue_tb;
  import kq_pkg::*;

  localparam int Units = 3;
  localparam int ResetCycles = 4;
  localparam int GoDelay = LStart - LReg - LAnn - 2;
  localparam int PrimeLead = GoDelay + LAnn + 2;
  localparam int Watchdog = 2_000_000;
  localparam int RandomRuns = 6;
  localparam int LongWait = 70_000;
  localparam logic [TimeoutWidth-1:0] BenchTimeout = 37;

  typedef struct {
    int                        cycle;
    err_code_e                 code;
    logic [ErrDetailWidth-1:0] detail;
  } event_t;

  typedef struct {
    int                        cycle;
    logic                      input_sel;
    logic [ResultBitWidth-1:0] result_bit;
    logic [DiscSetWidth-1:0]   disc_set;
    logic [WindowWidth-1:0]    window;
  } announce_t;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;
  int   checks;

  // ===========================================================================
  // Clock and watchdog
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("FAIL kq_issue_tb: watchdog expired at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // ===========================================================================
  // Stimulus schedules
  // ===========================================================================

  int                       prime_at        [      Units];
  int                       go_at           [      Units];
  bit                       clear_at_go     [      Units];
  int                       stop_at         [      Units] [$];
  int                       edge_at         [NumTriggers] [$];
  int                       broken_from     [NumTriggers];
  int                       link_stop_at    [      Units];
  int                       swap_ready_from [      Units];
  int                       swap_ready_until[      Units];
  logic [ TimeoutWidth-1:0] default_timeout;

  logic [NumResultBits-1:0] outcome_value;
  logic [NumResultBits-1:0] outcome_valid;
  logic [NumResultBits-1:0] outcome_invalid;
  logic [NumResultBits-1:0] outcome_pending;
  logic [NumResultBits-1:0] outcome_default;

  logic [        Units-1:0] prime;
  logic [        Units-1:0] go;
  logic [        Units-1:0] frames_clear;
  logic [        Units-1:0] stop;
  logic [        Units-1:0] swap_ready;
  logic [  NumTriggers-1:0] edge_seen;
  logic [  NumTriggers-1:0] broken;
  logic [        Units-1:0] link_stop;

  // Inputs change on the falling edge and hold for the cycle that follows.
  always @(negedge clk) begin
    for (int unit = 0; unit < Units; unit++) begin
      prime[unit]        = (cycle == prime_at[unit]);
      go[unit]           = (cycle == go_at[unit]);
      frames_clear[unit] = go[unit] && clear_at_go[unit];
      stop[unit]         = 1'b0;
      foreach (stop_at[unit][index]) begin
        if (stop_at[unit][index] == cycle) begin
          stop[unit] = 1'b1;
        end
      end
      swap_ready[unit] = (cycle >= swap_ready_from[unit]) && (cycle < swap_ready_until[unit]);
      link_stop[unit]  = (cycle == link_stop_at[unit]);
    end
    for (int trigger = 0; trigger < NumTriggers; trigger++) begin
      broken[trigger]    = (broken_from[trigger] >= 0) && (cycle >= broken_from[trigger]);
      edge_seen[trigger] = 1'b0;
      foreach (edge_at[trigger][index]) begin
        if (edge_at[trigger][index] == cycle) begin
          edge_seen[trigger] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Fetch and decode model
  // ===========================================================================

  instr_t             program_bank [Units] [2][$];
  int                 bank         [Units];
  int                 pointer      [Units];
  int                 holdoff      [Units];
  bit                 fetching     [Units];
  bit                 past_end     [Units];

  logic   [Units-1:0] source_valid;
  instr_t             source_word  [Units];
  logic   [Units-1:0] ready;
  logic   [Units-1:0] restart;
  logic   [Units-1:0] swap;
  logic   [Units-1:0] fetch_busy;

  function automatic instr_t past_end_word();
    instr_t word;
    word           = '0;
    word.op        = OP_ILLEGAL;
    word.halt      = 1'b1;
    word.halt_code = ERR_FETCH_PAST_END;
    return word;
  endfunction

  // The first word after a restart in cycle R is valid in R+3, so it reaches
  // the queue head in R+4.
  always @(posedge clk) begin
    for (int unit = 0; unit < Units; unit++) begin
      if (!rst_n) begin
        source_valid[unit] <= 1'b0;
        fetching[unit] = 1'b0;
        bank[unit]     = 0;
      end else if (restart[unit]) begin
        source_valid[unit] <= 1'b0;
        if (swap[unit]) begin
          bank[unit] = 1 - bank[unit];
        end
        pointer[unit]  = 0;
        holdoff[unit]  = 2;
        fetching[unit] = 1'b1;
        past_end[unit] = 1'b0;
      end else if (fetching[unit]) begin
        if (holdoff[unit] > 1) begin
          holdoff[unit]--;
        end else if (!source_valid[unit] || ready[unit]) begin
          source_valid[unit] <= 1'b0;
          if (pointer[unit] < program_bank[unit][bank[unit]].size()) begin
            source_word[unit]  <= program_bank[unit][bank[unit]][pointer[unit]];
            source_valid[unit] <= 1'b1;
            pointer[unit]++;
          end else if (!past_end[unit]) begin
            source_word[unit]  <= past_end_word();
            source_valid[unit] <= 1'b1;
            past_end[unit] = 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Devices under test
  // ===========================================================================

  ctrl_t                          control      [Units];
  ch_state_e                      state        [Units];
  err_code_e                      halt_code    [Units];
  logic      [ ProgAddrWidth-1:0] halt_addr    [Units];
  logic      [ ProgAddrWidth-1:0] pc           [Units];
  logic      [         Units-1:0] busy;
  logic      [         Units-1:0] late;
  logic      [         Units-1:0] invalid;
  logic      [         Units-1:0] err_valid;
  err_code_e                      err_code     [Units];
  logic      [ErrDetailWidth-1:0] err_detail   [Units];
  logic      [         Units-1:0] rdo_announce;
  logic      [         Units-1:0] rdo_cut;
  announce_t                      rdo_fields   [Units];
  logic      [   NumTriggers-1:0] waiting      [Units];
  logic      [         Units-1:0] bar_failed;
  ch_state_e                      start_state  [Units];

  kq_bar_if bars[NumChannels] ();
  kq_outcome_if outcome ();

  assign outcome.value         = outcome_value;
  assign outcome.valid         = outcome_valid;
  assign outcome.invalid       = outcome_invalid;
  assign outcome.pending       = outcome_pending;
  assign outcome.default_value = outcome_default;
  assign outcome.delivered     = '0;

  for (genvar unit = 0; unit < Units; unit++) begin : g_unit
    kq_instr_if instr_bus ();
    kq_ctrl_if ctrl_bus ();
    kq_start_if start_bus ();
    kq_trig_if trig_bus ();
    kq_rdo_if rdo_bus ();
    kq_err_if err_bus ();

    assign instr_bus.valid             = source_valid[unit];
    assign instr_bus.instr             = source_word[unit];
    assign instr_bus.swap_ready        = swap_ready[unit];
    assign ready[unit]                 = instr_bus.ready;
    assign restart[unit]               = instr_bus.restart;
    assign swap[unit]                  = instr_bus.swap;
    assign fetch_busy[unit]            = instr_bus.busy;

    assign start_bus.prime             = prime[unit];
    assign start_bus.go                = go[unit];
    assign start_bus.frames_clear      = frames_clear[unit];
    assign start_bus.stop              = link_stop[unit];
    assign start_state[unit]           = start_bus.state;

    assign trig_bus.edge_seen          = edge_seen;
    assign trig_bus.broken             = broken;
    assign waiting[unit]               = trig_bus.waiting;

    assign control[unit]               = ctrl_bus.ctrl;
    assign rdo_announce[unit]          = rdo_bus.announce;
    assign rdo_cut[unit]               = rdo_bus.cut;
    assign rdo_fields[unit].cycle      = 0;
    assign rdo_fields[unit].input_sel  = rdo_bus.input_sel;
    assign rdo_fields[unit].result_bit = rdo_bus.result_bit;
    assign rdo_fields[unit].disc_set   = rdo_bus.disc_set;
    assign rdo_fields[unit].window     = rdo_bus.window;
    assign err_valid[unit]             = err_bus.valid;
    assign err_code[unit]              = err_bus.code;
    assign err_detail[unit]            = err_bus.detail;
    assign bar_failed[unit]            = bars[unit].failed;

    kq_issue u_dut (
        .clk             (clk),
        .rst_n           (rst_n),
        .channel_index   (ChannelIdWidth'(unit)),
        .instr           (instr_bus),
        .ctrl            (ctrl_bus),
        .start           (start_bus),
        .trig            (trig_bus),
        .bar             (bars[unit]),
        .rdo             (rdo_bus),
        .outcome         (outcome),
        .err             (err_bus),
        .stop            (stop[unit]),
        .default_timeout (default_timeout),
        .state           (state[unit]),
        .halt_code       (halt_code[unit]),
        .halt_addr       (halt_addr[unit]),
        .pc              (pc[unit]),
        .busy            (busy[unit]),
        .late_flag_set   (late[unit]),
        .invalid_flag_set(invalid[unit])
    );
  end

  for (genvar channel = Units; channel < NumChannels; channel++) begin : g_idle_port
    assign bars[channel].arrive  = 1'b0;
    assign bars[channel].mask    = '0;
    assign bars[channel].timeout = '0;
    assign bars[channel].failed  = 1'b0;
  end

  kq_barrier u_barrier (
      .clk  (clk),
      .rst_n(rst_n),
      .bars (bars)
  );

  // ===========================================================================
  // Monitor
  // ===========================================================================

  ctrl_t                       ctrl_at     [Units][int];
  int                          pc_at       [Units][int];
  err_code_e                   halt_code_at[Units][int];
  logic                        failed_at   [Units][int];
  ch_state_e                   state_at    [Units][int];
  logic      [NumTriggers-1:0] waiting_at  [Units][int];
  int                          start_at    [Units][$];
  int                          start_pc    [Units][$];
  event_t                      events      [Units][$];
  int                          late_at     [Units][$];
  int                          invalid_at  [Units][$];
  announce_t                   announces   [Units][$];
  int                          cut_at      [Units][$];
  int                          restart_at  [Units][$];
  int                          swap_at     [Units][$];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unit = 0; unit < Units; unit++) begin
        ctrl_at[unit][cycle]      = control[unit];
        pc_at[unit][cycle]        = int'(pc[unit]);
        halt_code_at[unit][cycle] = halt_code[unit];
        failed_at[unit][cycle]    = bar_failed[unit];
        state_at[unit][cycle]     = state[unit];
        waiting_at[unit][cycle]   = waiting[unit];
        if (control[unit].start) begin
          start_at[unit].push_back(cycle);
          start_pc[unit].push_back(int'(pc[unit]));
        end
        if (err_valid[unit]) begin
          events[unit].push_back('{cycle, err_code[unit], err_detail[unit]});
        end
        if (late[unit]) begin
          late_at[unit].push_back(cycle);
        end
        if (invalid[unit]) begin
          invalid_at[unit].push_back(cycle);
        end
        if (rdo_announce[unit]) begin
          announces[unit].push_back('{cycle, rdo_fields[unit].input_sel,
                                    rdo_fields[unit].result_bit, rdo_fields[unit].disc_set,
                                    rdo_fields[unit].window});
        end
        if (rdo_cut[unit]) begin
          cut_at[unit].push_back(cycle);
        end
        if (restart[unit]) begin
          restart_at[unit].push_back(cycle);
        end
        if (swap[unit]) begin
          swap_at[unit].push_back(cycle);
        end
        if (start_state[unit] != state[unit] || fetch_busy[unit] != busy[unit]) begin
          $display("FAIL cycle %0d unit %0d: state copies disagree", cycle, unit);
          errors++;
        end
      end
    end
  end

  // ===========================================================================
  // Checking helpers
  // ===========================================================================

  function automatic void expect_value(string what, int unit, longint got, longint want);
    checks++;
    if (got != want) begin
      $display("FAIL unit %0d %s: got %0d, expected %0d", unit, what, got, want);
      errors++;
    end
  endfunction

  function automatic void expect_starts(int unit, int want[$]);
    expect_value("start count", unit, start_at[unit].size(), want.size());
    for (int index = 0; index < want.size() && index < start_at[unit].size(); index++) begin
      expect_value($sformatf("start %0d cycle", index), unit, start_at[unit][index], want[index]);
    end
  endfunction

  function automatic void expect_pcs(int unit, int want[$]);
    for (int index = 0; index < want.size() && index < start_pc[unit].size(); index++) begin
      expect_value($sformatf("start %0d pc", index), unit, start_pc[unit][index], want[index]);
    end
  endfunction

  // The run issues in [first, zero) and reports final in zero + L_DRAIN.
  function automatic void expect_end(int unit, int first, int zero, int draining,
                                     ch_state_e final_state);
    for (int at = first; at < zero; at++) begin
      expect_value($sformatf("active in %0d", at), unit, ctrl_at[unit][at].active, 1);
      expect_value($sformatf("state in %0d", at), unit, state_at[unit][at], CH_RUNNING);
    end
    for (int at = zero; at < zero + LDrain + 3; at++) begin
      expect_value($sformatf("active in %0d", at), unit, ctrl_at[unit][at].active, 0);
    end
    for (int at = draining; at < zero + LDrain; at++) begin
      expect_value($sformatf("state in %0d", at), unit, state_at[unit][at], CH_DRAINING);
    end
    expect_value("final state", unit, state_at[unit][zero+LDrain], final_state);
    expect_value("final state held", unit, state_at[unit][zero+LDrain+2], final_state);
  endfunction

  function automatic void expect_halt(int unit, int zero, err_code_e code, int address);
    expect_end(unit, go_at[unit] + LAnn + 2, zero, zero, CH_HALTED);
    expect_value("halt code", unit, halt_code[unit], code);
    expect_value("halt address", unit, halt_addr[unit], address);
    expect_value("pc after halt", unit, pc[unit], address);
    expect_value("failed flag", unit, bar_failed[unit], 1);
  endfunction

  function automatic void expect_events(int unit, event_t want[$]);
    expect_value("event count", unit, events[unit].size(), want.size());
    for (int index = 0; index < want.size() && index < events[unit].size(); index++) begin
      expect_value($sformatf("event %0d cycle", index), unit, events[unit][index].cycle,
                   want[index].cycle);
      expect_value($sformatf("event %0d code", index), unit, events[unit][index].code,
                   want[index].code);
      expect_value($sformatf("event %0d detail", index), unit, events[unit][index].detail,
                   want[index].detail);
    end
  endfunction

  // ===========================================================================
  // Instruction builders
  // ===========================================================================

  function automatic instr_t make(opcode_e op, longint duration);
    instr_t word;
    word             = '0;
    word.op          = op;
    word.duration    = DurationWidth'(duration);
    word.cond_mode   = COND_ALWAYS;
    word.env.flat    = 1'b1;
    word.env.length  = EnvLenWidth'(1);
    word.env.stretch = StretchWidth'(1);
    return word;
  endfunction

  function automatic instr_t make_sync(int trigger, int timeout);
    instr_t word;
    word              = make(OP_SYNC, 0);
    word.sync_trigger = TriggerIdWidth'(trigger);
    word.timeout      = TimeoutWidth'(timeout);
    return word;
  endfunction

  function automatic instr_t make_bar(int mask, int timeout);
    instr_t word;
    word          = make(OP_BAR, 0);
    word.bar_mask = NumChannels'(mask);
    word.timeout  = TimeoutWidth'(timeout);
    return word;
  endfunction

  function automatic instr_t make_halt(err_code_e code);
    instr_t word;
    word           = make(OP_ILLEGAL, 1);
    word.halt      = 1'b1;
    word.halt_code = code;
    return word;
  endfunction

  function automatic instr_t make_pulse();
    instr_t word;
    opcode_e op;
    int choice;
    int roll;
    choice = $urandom_range(4);
    op = (choice == 0) ? OP_STA : (choice == 1) ? OP_STF : (choice == 2) ? OP_STP :
        (choice == 3) ? OP_STAP : OP_RDO;
    roll = $urandom_range(99);
    word = make(op, (roll < 55) ? 1 : (roll < 85) ? $urandom_range(2, 4) : $urandom_range(5, 30));
    word.silent = ($urandom_range(3) == 0);
    word.frame = FrameIdWidth'($urandom);
    if ($urandom_range(1) == 0) begin
      word.env.flat    = 1'b0;
      word.env.start   = EnvAddrWidth'($urandom);
      word.env.length  = EnvLenWidth'($urandom_range(1, 16384));
      word.env.stretch = StretchWidth'($urandom_range(1, 16));
    end
    case (op)
      OP_STA: begin
        word.amp_upd = 1'b1;
        word.amp     = AmpWidth'($urandom);
      end
      OP_STF: begin
        word.freq_upd = 1'b1;
        word.freq     = FreqWidth'($urandom);
      end
      OP_STP: begin
        word.phase_upd = 1'b1;
        word.phase_add = 1'($urandom);
        word.phase     = {16'($urandom), 16'h0};
      end
      OP_STAP: begin
        word.amp_upd   = 1'b1;
        word.amp       = {14'($urandom), 2'b00};
        word.phase_upd = 1'b1;
        word.phase     = {14'($urandom), 18'h0};
      end
      default: begin
        word.rdo_input = 1'($urandom);
        word.rdo_bit   = ResultBitWidth'($urandom);
        word.rdo_disc  = DiscSetWidth'($urandom);
        word.duration  = DurationWidth'(word.duration[WindowWidth-1:0]);
      end
    endcase
    if (op != OP_RDO && $urandom_range(2) == 0) begin
      word.cond_mode = ($urandom_range(1) == 0) ? COND_IF_SET : COND_IF_CLEAR;
      word.cond_bit  = ResultBitWidth'($urandom);
    end
    return word;
  endfunction

  // ===========================================================================
  // Scenario control
  // ===========================================================================

  function automatic void clear_bench();
    for (int unit = 0; unit < Units; unit++) begin
      prime_at[unit]         = -1;
      go_at[unit]            = -1;
      clear_at_go[unit]      = 1'b0;
      swap_ready_from[unit]  = -1;
      swap_ready_until[unit] = -1;
      stop_at[unit].delete();
      link_stop_at[unit] = -1;
      program_bank[unit][0].delete();
      program_bank[unit][1].delete();
      ctrl_at[unit].delete();
      pc_at[unit].delete();
      halt_code_at[unit].delete();
      failed_at[unit].delete();
      state_at[unit].delete();
      waiting_at[unit].delete();
      start_at[unit].delete();
      start_pc[unit].delete();
      events[unit].delete();
      late_at[unit].delete();
      invalid_at[unit].delete();
      announces[unit].delete();
      cut_at[unit].delete();
      restart_at[unit].delete();
      swap_at[unit].delete();
    end
    for (int trigger = 0; trigger < NumTriggers; trigger++) begin
      edge_at[trigger].delete();
      broken_from[trigger] = -1;
    end
  endfunction

  task automatic reset_bench();
    rst_n = 1'b0;
    clear_bench();
    default_timeout = BenchTimeout;
    outcome_value   = '0;
    outcome_valid   = '0;
    outcome_invalid = '0;
    outcome_pending = '0;
    outcome_default = '0;
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  function automatic void load(int unit, int bank_index, instr_t words[$]);
    foreach (words[index]) begin
      words[index].pc = ProgAddrWidth'(index);
      program_bank[unit][bank_index].push_back(words[index]);
    end
  endfunction

  // prime in P, go in P+GoDelay, first decision one cycle after go and first
  // start in P+PrimeLead
  function automatic int schedule_start(int unit, int prime_cycle);
    prime_at[unit] = prime_cycle;
    go_at[unit]    = prime_cycle + GoDelay;
    return prime_cycle + PrimeLead;
  endfunction

  function automatic void expect_cuts(int unit, int want[$]);
    expect_value("cut count", unit, cut_at[unit].size(), want.size());
    for (int index = 0; index < want.size() && index < cut_at[unit].size(); index++) begin
      expect_value($sformatf("cut %0d cycle", index), unit, cut_at[unit][index], want[index]);
    end
  endfunction

  task automatic run_until(int last);
    while (cycle <= last) @(negedge clk);
  endtask


  // ===========================================================================
  // Random timed programs
  // ===========================================================================

  instr_t random_words[Units][$];

  // Returns the start cycle of the closing END.
  function automatic int build_random(int unit, int first, logic long_waits);
    instr_t words[$];
    int     at;
    repeat ($urandom_range(8, 40)) words.push_back(make_pulse());
    repeat ($urandom_range(
        3
    )) begin
      words.insert($urandom_range(words.size()), make(OP_WAIT, $urandom_range(1, 9)));
    end
    if (long_waits) begin
      words.insert($urandom_range(words.size()), make(OP_WAIT, LongWait + $urandom_range(999)));
      words.insert($urandom_range(words.size()), make(OP_RDO, LongWait + $urandom_range(999)));
    end
    words.push_back(make(OP_END, $urandom_range(LSwap, LSwap + 4)));

    at = first;
    foreach (words[index]) begin
      words[index].pc = ProgAddrWidth'(index);
      if (words[index].op != OP_END) begin
        at += int'(words[index].duration);
      end
    end
    random_words[unit]    = words;
    program_bank[unit][0] = words;
    clear_at_go[unit]     = 1'($urandom);
    void'(schedule_start(unit, first - PrimeLead));
    return at;
  endfunction

  function automatic void check_random(int unit, int first);
    instr_t words       [$];
    int     starts      [$];
    ctrl_t  want;
    int     at;
    int     end_cycle;
    int     late_want   [$];
    int     invalid_want[$];
    event_t events_want [$];
    instr_t rdo_want    [$];
    int     rdo_index;

    words = random_words[unit];
    at    = first;
    want  = '0;
    foreach (words[index]) begin
      instr_t word;
      logic   conditional;
      logic   usable;
      logic   bit_value;
      logic   applies;
      logic   is_invalid;

      word = words[index];
      if (word.op == OP_END) begin
        end_cycle = at;
        break;
      end
      starts.push_back(at);

      // condition
      conditional = (word.cond_mode != COND_ALWAYS);
      usable = outcome_valid[word.cond_bit] && !outcome_pending[word.cond_bit] &&
          !outcome_invalid[word.cond_bit];
      bit_value = usable ? outcome_value[word.cond_bit] : outcome_default[word.cond_bit];
      applies = !conditional || (bit_value == (word.cond_mode == COND_IF_SET));
      is_invalid = outcome_invalid[word.cond_bit] && !outcome_pending[word.cond_bit];
      if (conditional && !usable) begin
        if (is_invalid) begin
          invalid_want.push_back(at);
        end else begin
          late_want.push_back(at);
        end
        events_want.push_back('{at + 1, is_invalid ? ERR_COND_INVALID : ERR_COND_LATE,
                              {1'b0, word.pc, word.cond_bit}});
      end
      if (word.op == OP_RDO) begin
        rdo_want.push_back(word);
      end

      // context
      if (word.op != OP_WAIT && applies) begin
        want.on    = !word.silent;
        want.frame = word.frame;
        if (word.amp_upd) begin
          want.amp = word.amp;
        end
      end

      // every cycle of the instruction
      for (int step = 0; step < int'(word.duration); step++) begin
        ctrl_t got;
        logic  updates;
        got     = ctrl_at[unit][at+step];
        updates = (step == 0) && (word.op != OP_WAIT) && applies;
        expect_value("start flag", unit, got.start, step == 0);
        expect_value("run start", unit, got.run_start, (step == 0) && (index == 0));
        expect_value("frames clear", unit, got.frames_clear,
                     (step == 0) && (index == 0) && clear_at_go[unit]);
        expect_value("on", unit, got.on, want.on);
        expect_value("frame", unit, got.frame, want.frame);
        expect_value("amplitude", unit, got.amp, want.amp);
        expect_value("envelope restart", unit, got.env_restart, updates && !word.silent);
        expect_value("frequency update", unit, got.freq_upd, updates && word.freq_upd);
        expect_value("phase update", unit, got.phase_upd, updates && word.phase_upd);
        if (updates && word.freq_upd) begin
          expect_value("frequency", unit, got.freq, word.freq);
        end
        if (updates && word.phase_upd) begin
          expect_value("phase", unit, got.phase, word.phase);
          expect_value("phase add", unit, got.phase_add, word.phase_add);
        end
        if (updates && !word.silent) begin
          expect_value("envelope", unit, got.env, word.env);
        end
      end
      at += int'(word.duration);
    end

    // run and flags
    expect_starts(unit, starts);
    expect_end(unit, first, end_cycle, end_cycle + 1, CH_DONE);
    expect_value("start flag of END", unit, ctrl_at[unit][end_cycle].start, 0);
    expect_value("state in the END cycle", unit, state_at[unit][end_cycle], CH_RUNNING);
    expect_value("late pulses", unit, late_at[unit].size(), late_want.size());
    foreach (late_want[index]) begin
      if (index < late_at[unit].size()) begin
        expect_value("late cycle", unit, late_at[unit][index], late_want[index]);
      end
    end
    expect_value("invalid pulses", unit, invalid_at[unit].size(), invalid_want.size());
    foreach (invalid_want[index]) begin
      if (index < invalid_at[unit].size()) begin
        expect_value("invalid cycle", unit, invalid_at[unit][index], invalid_want[index]);
      end
    end
    expect_events(unit, events_want);

    // readout requests
    expect_value("announces", unit, announces[unit].size(), rdo_want.size());
    expect_cuts(unit, '{});
    foreach (rdo_want[index]) begin
      if (index < announces[unit].size()) begin
        rdo_index = int'(rdo_want[index].pc);
        expect_value("announce lead", unit, announces[unit][index].cycle + LAnn, starts[rdo_index]);
        expect_value("RDO window", unit, announces[unit][index].window, rdo_want[index].duration);
        expect_value("RDO bit", unit, announces[unit][index].result_bit, rdo_want[index].rdo_bit);
        expect_value("RDO input", unit, announces[unit][index].input_sel,
                     rdo_want[index].rdo_input);
        expect_value("RDO set", unit, announces[unit][index].disc_set, rdo_want[index].rdo_disc);
      end
    end
    expect_value("restart count", unit, restart_at[unit].size(), 1);
    expect_value("restart cycle", unit, restart_at[unit][0], prime_at[unit]);
    expect_value("swap count", unit, swap_at[unit].size(), 0);
  endfunction

  // Two runs follow each reset, so the second one starts from the context
  // that the first left behind.
  task automatic random_programs(int run);
    int first;
    int last;
    reset_bench();
    for (int pass = 0; pass < 2; pass++) begin
      clear_bench();
      outcome_value   = $urandom;
      outcome_valid   = $urandom;
      outcome_invalid = $urandom;
      outcome_pending = $urandom;
      outcome_default = $urandom;
      if (run == 0 && pass == 0) begin
        outcome_valid   = '0;
        outcome_invalid = '0;
        outcome_pending = '0;
      end

      first = cycle + 20;
      last  = 0;
      for (int unit = 0; unit < Units; unit++) begin
        int end_cycle;
        end_cycle = build_random(unit, first + unit, (run == 0) && (pass == 0) && (unit == 1));
        if (end_cycle > last) begin
          last = end_cycle;
        end
      end
      run_until(last + LDrain + 5);
      for (int unit = 0; unit < Units; unit++) begin
        check_random(unit, first + unit);
      end
    end
  endtask

  // ===========================================================================
  // SYNC
  // ===========================================================================

  task automatic scenario_sync();
    int first;
    int sync_one;
    int sync_two;
    int sync_three;

    reset_bench();
    first = cycle + 20;
    for (int unit = 0; unit < Units; unit++) begin
      void'(schedule_start(unit, first - PrimeLead));
    end
    sync_one   = first + 3;
    sync_two   = sync_one + 7 + LSync + 2;
    sync_three = sync_two + 9 + LSync + 1;

    // Edges in S + timeout - 1, in S, before S and in S + timeout.
    load(0, 0,
         '{
             make(OP_STA, 3),
             make_sync(1, 0),
             make(OP_STA, 2),
             make_sync(2, 10),
             make(OP_WAIT, 1),
             make_sync(0, 5),
             make(OP_STA, 1)
         });
    load(1, 0,
         '{make(OP_WAIT, 6), make_sync(1, 0), make_sync(3, 100), make_sync(3, 0), make(OP_STA, 1)});
    load(2, 0, '{make_sync(0, 1), make_sync(0, 1), make(OP_STA, 1)});
    edge_at[1].push_back(sync_one + 7);
    edge_at[2].push_back(sync_two + 9);
    edge_at[0].push_back(sync_three - 1);
    edge_at[0].push_back(sync_three + 5);
    edge_at[3].push_back(first + 10 + LSync);
    edge_at[0].push_back(first);

    run_until(first + 20 + 2 * LSync + int'(BenchTimeout) + LDrain + 5);

    expect_starts(
        0, '{first, sync_one, sync_one + 7 + LSync, sync_two, sync_two + 9 + LSync, sync_three});
    expect_halt(0, sync_three + 5, ERR_SYNC_TIMEOUT, 5);
    expect_events(0, '{'{sync_three + 6, ERR_SYNC_TIMEOUT, 16'd5}});
    expect_value("waiting at SYNC start", 0, waiting_at[0][sync_one], 4'b0010);
    expect_value("waiting at the edge", 0, waiting_at[0][sync_one+7], 4'b0010);
    expect_value("waiting after the edge", 0, waiting_at[0][sync_one+8], 4'b0000);
    expect_value("waiting in the halt cycle", 0, waiting_at[0][sync_three+5], 4'b0000);

    expect_starts(1, '{first, first + 6, first + 10 + LSync, first + 10 + 2 * LSync});
    expect_halt(1, first + 10 + 2 * LSync + int'(BenchTimeout), ERR_SYNC_TIMEOUT, 3);
    expect_events(1, '{'{first + 11 + 2 * LSync + int'(BenchTimeout), ERR_SYNC_TIMEOUT, 16'd3}});
    expect_value("waiting on the default timeout", 1, waiting_at[1][first+50], 4'b1000);
    expect_value("not waiting before the SYNC start", 1, waiting_at[1][first+5], 4'b0000);

    expect_starts(2, '{first, first + LSync});
    expect_halt(2, first + LSync + 1, ERR_SYNC_TIMEOUT, 1);
    expect_events(2, '{'{first + LSync + 2, ERR_SYNC_TIMEOUT, 16'd1}});
  endtask

  // ===========================================================================
  // SYNC on a broken line
  // ===========================================================================

  // broken_from is the first cycle in which the channel sees the BROKEN bit,
  // B + 2 for a mark in B, so the halt comes in max(S, broken_from + 1).
  task automatic scenario_sync_broken();
    int first;
    int sync_zero;
    int sync_one;
    int sync_two;

    reset_bench();
    first = cycle + 20;
    for (int unit = 0; unit < Units; unit++) begin
      void'(schedule_start(unit, first - PrimeLead));
    end
    sync_zero = first + 3;
    sync_one  = first + 4;
    sync_two  = first + 2;

    // Mark while waiting, mark seen one cycle before S, mark seen in S
    load(0, 0, '{make(OP_STA, 3), make_sync(1, 0), make(OP_STA, 1)});
    load(1, 0, '{make(OP_WAIT, 4), make_sync(2, 0), make(OP_STA, 1)});
    load(2, 0, '{make(OP_WAIT, 2), make_sync(3, 0), make(OP_STA, 1)});
    broken_from[1] = sync_zero + 6;
    broken_from[2] = sync_one - 1;
    broken_from[3] = sync_two;

    run_until(first + 20 + LDrain + 5);

    expect_starts(0, '{first, sync_zero});
    expect_halt(0, sync_zero + 7, ERR_SYNC_BROKEN, 1);
    expect_events(0, '{'{sync_zero + 8, ERR_SYNC_BROKEN, 16'd1}});
    expect_value("waiting before the mark", 0, waiting_at[0][sync_zero+6], 4'b0010);
    expect_value("waiting in the halt cycle", 0, waiting_at[0][sync_zero+7], 4'b0000);

    expect_starts(1, '{first});
    expect_halt(1, sync_one, ERR_SYNC_BROKEN, 1);
    expect_events(1, '{'{sync_one + 1, ERR_SYNC_BROKEN, 16'd1}});
    expect_value("not waiting on a broken line", 1, waiting_at[1][sync_one], 4'b0000);

    expect_starts(2, '{first, sync_two});
    expect_halt(2, sync_two + 1, ERR_SYNC_BROKEN, 1);
    expect_events(2, '{'{sync_two + 2, ERR_SYNC_BROKEN, 16'd1}});
  endtask

  // An edge in the cycle before the halt still wins, a later SYNC on the
  // marked line halts at its start, and a mark meeting the timeout names the
  // mark.
  task automatic scenario_sync_broken_edge();
    int first;
    int sync_zero;
    int resume;
    int sync_one;

    reset_bench();
    first = cycle + 20;
    for (int unit = 0; unit < Units; unit++) begin
      void'(schedule_start(unit, first - PrimeLead));
    end
    sync_zero = first + 3;
    resume    = sync_zero + 4 + LSync;
    sync_one  = first + 3;

    load(0, 0, '{make(OP_STA, 3), make_sync(0, 0), make_sync(0, 0), make(OP_STA, 1)});
    load(1, 0, '{make(OP_STA, 3), make_sync(1, 5), make(OP_STA, 1)});
    load(2, 0, '{make(OP_STA, 3), make_sync(2, 0), make(OP_STA, 1), make(OP_END, LSwap)});
    broken_from[0] = sync_zero + 4;
    edge_at[0].push_back(sync_zero + 4);
    broken_from[1] = sync_one + 4;
    edge_at[2].push_back(first + 6);
    edge_at[2].push_back(first + 7);

    run_until(first + 20 + LSync + LDrain + 5);

    expect_starts(0, '{first, sync_zero});
    expect_halt(0, resume, ERR_SYNC_BROKEN, 2);
    expect_events(0, '{'{resume + 1, ERR_SYNC_BROKEN, 16'd2}});

    expect_starts(1, '{first, sync_one});
    expect_halt(1, sync_one + 5, ERR_SYNC_BROKEN, 1);
    expect_events(1, '{'{sync_one + 6, ERR_SYNC_BROKEN, 16'd1}});

    expect_starts(2, '{first, first + 3, first + 6 + LSync});
    expect_end(2, first, first + 7 + LSync, first + 8 + LSync, CH_DONE);
    expect_events(2, '{});
  endtask

  // ===========================================================================
  // Link stop
  // ===========================================================================

  // The link stop acts like the host stop on a busy channel and leaves an
  // idle one alone.
  task automatic scenario_link_stop();
    int first;
    int prime_cycle;

    reset_bench();
    first       = cycle + 20;
    prime_cycle = first - PrimeLead;

    void'(schedule_start(0, prime_cycle));
    void'(schedule_start(1, prime_cycle));
    load(0, 0, '{make(OP_STA, 1), make(OP_WAIT, 1000)});
    load(1, 0, '{make(OP_STA, 1), make(OP_END, LSwap)});
    link_stop_at[0] = first + 20;
    link_stop_at[1] = prime_cycle;
    link_stop_at[2] = first;

    run_until(first + 25 + LDrain + 5);

    expect_starts(0, '{first, first + 1});
    expect_end(0, first, first + 21, first + 21, CH_STOPPED);
    expect_events(0, '{});
    expect_cuts(0, '{first + 22});
    expect_value("halt code after the link stop", 0, halt_code[0], ERR_NONE);

    expect_starts(1, '{});
    expect_end(1, prime_cycle + 1, prime_cycle + 1, prime_cycle + 1, CH_STOPPED);
    expect_events(1, '{});

    expect_value("idle before the link stop", 2, state_at[2][first], CH_IDLE);
    expect_value("idle after the link stop", 2, state_at[2][first+5], CH_IDLE);
    expect_value("failed after the link stop", 2, bar_failed[2], 0);
  endtask

  // ===========================================================================
  // BAR
  // ===========================================================================

  task automatic scenario_bar();
    int first;
    int full;
    int pair;
    int paired;

    reset_bench();
    first = cycle + 20;
    for (int unit = 0; unit < Units; unit++) begin
      void'(schedule_start(unit, first - PrimeLead));
    end

    // Full barrier, a pair inside a wider waiting mask, completion in the
    // timeout cycle, and a member halting while the other waits.
    load(0, 0,
         '{
             make(OP_WAIT, 2),
             make_bar(7, 0),
             make(OP_WAIT, 1),
             make_bar(3, 0),
             make_bar(3, 7),
             make_bar(3, 100)
         });
    load(1, 0,
         '{
             make(OP_WAIT, 10),
             make_bar(7, 0),
             make(OP_WAIT, 4),
             make_bar(3, 0),
             make(OP_WAIT, 7),
             make_bar(3, 0),
             make(OP_WAIT, 30),
             make_halt(ERR_ILLEGAL_OPCODE)
         });
    load(2, 0, '{make(OP_WAIT, 5), make_bar(7, 0), make_bar(7, 0)});

    // last arrivals in first + 10, full + 4 and pair + 7 (the timeout cycle)
    full   = first + 10 + LBar;
    pair   = full + 4 + LBar;
    paired = pair + 7 + LBar;

    run_until(paired + 40 + LDrain + 5);

    expect_starts(0, '{first, first + 2, full, full + 1, pair, paired});
    expect_halt(0, paired + 33, ERR_BAR_MEMBER_HALTED, 5);
    expect_events(0, '{'{paired + 34, ERR_BAR_MEMBER_HALTED, 16'd5}});

    expect_starts(1, '{first, first + 10, full, full + 4, pair, pair + 7, paired});
    expect_halt(1, paired + 30, ERR_ILLEGAL_OPCODE, 7);
    expect_events(1, '{'{paired + 31, ERR_ILLEGAL_OPCODE, 16'd7}});

    expect_starts(2, '{first, first + 5, full});
    expect_halt(2, full + int'(BenchTimeout) + 3, ERR_BAR_TIMEOUT, 2);
    expect_events(2, '{'{full + int'(BenchTimeout) + 4, ERR_BAR_TIMEOUT, 16'd2}});
  endtask

  // ===========================================================================
  // Member failure against a timeout
  // ===========================================================================

  task automatic scenario_bar_race();
    int first;

    reset_bench();
    first = cycle + 20;
    for (int unit = 0; unit < Units; unit++) begin
      void'(schedule_start(unit, first - PrimeLead));
    end

    // Unit 1 halts in A + timeout of unit 0 and in A + timeout + 1 of unit 2.
    load(0, 0, '{make_bar(3, 10), make(OP_STA, 1)});
    load(1, 0, '{make(OP_WAIT, 10), make_halt(ERR_ILLEGAL_OPCODE)});
    load(2, 0, '{make_bar(6, 9), make(OP_STA, 1)});

    run_until(first + 20 + LDrain + 5);

    expect_starts(0, '{first});
    expect_halt(0, first + 13, ERR_BAR_MEMBER_HALTED, 0);
    expect_events(0, '{'{first + 14, ERR_BAR_MEMBER_HALTED, 16'd0}});

    expect_halt(1, first + 10, ERR_ILLEGAL_OPCODE, 1);

    expect_starts(2, '{first});
    expect_halt(2, first + 12, ERR_BAR_TIMEOUT, 0);
    expect_events(2, '{'{first + 13, ERR_BAR_TIMEOUT, 16'd0}});
  endtask

  // ===========================================================================
  // Halts
  // ===========================================================================

  task automatic scenario_halts();
    int first;

    reset_bench();
    first = cycle + 20;
    for (int unit = 0; unit < Units; unit++) begin
      void'(schedule_start(unit, first - PrimeLead));
    end

    // A member that halted before the BAR started, and illegal instructions
    // after a long and after two one-cycle instructions.
    load(0, 0, '{make(OP_WAIT, 30), make_bar(5, 0), make(OP_STA, 1)});
    load(1, 0, '{make(OP_STA, 2), make(OP_WAIT, 3), make_halt(ERR_ILLEGAL_FIELD)});
    load(2, 0, '{make(OP_WAIT, 1), make(OP_WAIT, 1), make_halt(ERR_ZERO_DURATION)});

    run_until(first + 40 + LDrain + 5);

    expect_starts(0, '{first, first + 30});
    expect_halt(0, first + 33, ERR_BAR_MEMBER_HALTED, 1);
    expect_events(0, '{'{first + 34, ERR_BAR_MEMBER_HALTED, 16'd1}});

    expect_starts(1, '{first, first + 2});
    expect_halt(1, first + 5, ERR_ILLEGAL_FIELD, 2);
    expect_events(1, '{'{first + 6, ERR_ILLEGAL_FIELD, 16'd2}});

    expect_starts(2, '{first, first + 1});
    expect_halt(2, first + 2, ERR_ZERO_DURATION, 2);
    expect_events(2, '{'{first + 3, ERR_ZERO_DURATION, 16'd2}});

    // A new START clears the halt record, the pc and the failed flag, a halt
    // at the first start names address 0, and a BAR times out after one
    // cycle.
    clear_bench();
    first = cycle + 20;
    for (int unit = 0; unit < Units; unit++) begin
      void'(schedule_start(unit, first - PrimeLead));
    end
    load(0, 0, '{make_bar(3, 1), make(OP_STA, 1)});
    load(1, 0, '{make(OP_STA, 2), make(OP_END, LSwap)});
    load(2, 0, '{make_halt(ERR_ILLEGAL_OPCODE), make(OP_STA, 2)});

    run_until(first + 6 + LDrain + 5);

    expect_value("pc while primed", 1, pc_at[1][first-1], 0);
    expect_value("halt code while primed", 1, halt_code_at[1][first-1], ERR_NONE);
    expect_value("failed while primed", 1, failed_at[1][first-1], 0);
    expect_starts(1, '{first});
    expect_end(1, first, first + 2, first + 3, CH_DONE);
    expect_value("halt code after a new START", 1, halt_code[1], ERR_NONE);
    expect_value("halt address after a new START", 1, halt_addr[1], 0);
    expect_events(1, '{});
    expect_halt(2, first, ERR_ILLEGAL_OPCODE, 0);
    expect_events(2, '{'{first + 1, ERR_ILLEGAL_OPCODE, 16'd0}});
    expect_starts(0, '{first});
    expect_halt(0, first + 4, ERR_BAR_TIMEOUT, 0);
    expect_events(0, '{'{first + 5, ERR_BAR_TIMEOUT, 16'd0}});
  endtask

  // ===========================================================================
  // Stop
  // ===========================================================================

  task automatic scenario_stop();
    int first;
    int prime_cycle;
    int second;

    reset_bench();
    first       = cycle + 20;
    prime_cycle = first - PrimeLead;

    // running, primed and idle channels, then a new run of the idle one
    void'(schedule_start(0, prime_cycle));
    void'(schedule_start(1, prime_cycle));
    load(0, 0, '{make(OP_STA, 1), make(OP_WAIT, 1000)});
    load(1, 0, '{make(OP_STA, 1), make(OP_END, LSwap)});
    load(2, 0, '{make(OP_STA, 2), make(OP_END, LSwap)});
    stop_at[0].push_back(first + 20);
    stop_at[1].push_back(prime_cycle + 3);
    stop_at[2].push_back(first);

    run_until(first + 5);
    second = schedule_start(2, first + 10);
    run_until(second + 2 + LDrain + 5);

    expect_starts(0, '{first, first + 1});
    expect_end(0, first, first + 21, first + 21, CH_STOPPED);
    expect_events(0, '{});
    expect_cuts(0, '{first + 22});
    expect_value("halt code after stop", 0, halt_code[0], ERR_NONE);
    expect_value("failed after stop", 0, bar_failed[0], 1);

    expect_starts(1, '{});
    expect_value("primed", 1, state_at[1][prime_cycle+3], CH_PRIMED);
    expect_end(1, prime_cycle + 4, prime_cycle + 4, prime_cycle + 4, CH_STOPPED);
    expect_value("active after go", 1, ctrl_at[1][first].active, 0);
    expect_events(1, '{});
    expect_cuts(1, '{prime_cycle + 5});

    expect_value("idle before stop", 2, state_at[2][first], CH_IDLE);
    expect_value("stopped at once", 2, state_at[2][first+1], CH_STOPPED);
    expect_value("primed again", 2, state_at[2][first+11], CH_PRIMED);
    expect_starts(2, '{second});
    expect_end(2, second, second + 2, second + 3, CH_DONE);
    expect_value("failed after a new START", 2, bar_failed[2], 0);
    expect_events(2, '{});
    expect_cuts(2, '{});
  endtask

  // ===========================================================================
  // Final state races
  // ===========================================================================

  task automatic scenario_final();
    int first;

    reset_bench();
    first = cycle + 20;
    for (int unit = 0; unit < Units; unit++) begin
      void'(schedule_start(unit, first - PrimeLead));
    end

    // stop while draining, stop with a halt, and fetch past the end
    load(0, 0, '{make(OP_STA, 2), make(OP_END, LSwap)});
    load(1, 0, '{make(OP_WAIT, 4), make_halt(ERR_ILLEGAL_OPCODE)});
    load(2, 0, '{make(OP_STA, 1), make(OP_STA, 1), make(OP_WAIT, 2)});
    stop_at[0].push_back(first + 10);
    stop_at[1].push_back(first + 3);

    run_until(first + 10 + LDrain + 5);

    expect_starts(0, '{first});
    expect_end(0, first, first + 2, first + 3, CH_DONE);
    expect_value("failed after END", 0, bar_failed[0], 0);
    expect_events(0, '{});

    expect_starts(1, '{first});
    expect_halt(1, first + 4, ERR_ILLEGAL_OPCODE, 1);
    expect_events(1, '{'{first + 5, ERR_ILLEGAL_OPCODE, 16'd1}});

    expect_starts(2, '{first, first + 1, first + 2});
    expect_halt(2, first + 4, ERR_FETCH_PAST_END, 0);
    expect_events(2, '{'{first + 5, ERR_FETCH_PAST_END, 16'd1024}});
  endtask

  // ===========================================================================
  // Stops at a barrier and at the first start
  // ===========================================================================

  task automatic scenario_corners();
    int first;
    int prime_cycle;

    reset_bench();
    first       = cycle + 20;
    prime_cycle = first - PrimeLead;
    for (int unit = 0; unit < Units; unit++) begin
      void'(schedule_start(unit, prime_cycle));
    end

    // A member stopped while waiting is not counted by a later arrival, and a
    // stop in the prime cycle drains the primed channel.
    load(0, 0, '{make_bar(3, 0), make(OP_STA, 1)});
    load(1, 0, '{make(OP_WAIT, 6), make_bar(3, 0), make(OP_STA, 1)});
    load(2, 0, '{make(OP_STA, 1)});
    stop_at[0].push_back(first + 4);
    stop_at[2].push_back(prime_cycle);

    run_until(first + 10 + LDrain + 5);

    expect_starts(0, '{first});
    expect_end(0, first, first + 5, first + 5, CH_STOPPED);
    expect_events(0, '{});

    expect_starts(1, '{first, first + 6});
    expect_halt(1, first + 9, ERR_BAR_MEMBER_HALTED, 1);
    expect_events(1, '{'{first + 10, ERR_BAR_MEMBER_HALTED, 16'd1}});

    expect_starts(2, '{});
    expect_value("restart with the stop", 2, restart_at[2].size(), 1);
    expect_end(2, prime_cycle + 1, prime_cycle + 1, prime_cycle + 1, CH_STOPPED);

    // The first instruction is illegal, past the end, or an END.
    reset_bench();
    first = cycle + 20;
    for (int unit = 0; unit < Units; unit++) begin
      void'(schedule_start(unit, first - PrimeLead));
    end
    load(0, 0, '{make_halt(ERR_ILLEGAL_FIELD), make(OP_STA, 1)});
    load(2, 0, '{make(OP_END, LSwap)});
    clear_at_go[0] = 1'b1;

    run_until(first + LDrain + 5);

    expect_starts(0, '{});
    expect_halt(0, first, ERR_ILLEGAL_FIELD, 0);
    expect_events(0, '{'{first + 1, ERR_ILLEGAL_FIELD, 16'd0}});
    expect_value("frames clear of a halted start", 0, ctrl_at[0][first].frames_clear, 1);

    expect_starts(1, '{});
    expect_halt(1, first, ERR_FETCH_PAST_END, 0);
    expect_events(1, '{'{first + 1, ERR_FETCH_PAST_END, 16'd1024}});

    expect_starts(2, '{});
    expect_value("run start of an END", 2, ctrl_at[2][first].run_start, 0);
    expect_end(2, first, first, first + 1, CH_DONE);
  endtask

  // ===========================================================================
  // Stop in a start cycle
  // ===========================================================================

  task automatic scenario_stop_at_start();
    int     first;
    instr_t conditional;

    reset_bench();
    first = cycle + 20;
    for (int unit = 0; unit < Units; unit++) begin
      void'(schedule_start(unit, first - PrimeLead));
    end

    // The instruction due in the stop cycle takes no effect: its RDO was
    // announced and is cut, and there is no condition event and no swap.
    conditional           = make(OP_STA, 1);
    conditional.cond_mode = COND_IF_SET;
    conditional.cond_bit  = 5'd4;
    load(0, 0, '{make(OP_STA, 2), make(OP_RDO, 5), make(OP_STA, 1)});
    load(1, 0, '{make(OP_WAIT, 2), conditional, make(OP_STA, 1)});
    load(2, 0, '{make(OP_WAIT, 3), make(OP_END, LSwap)});
    load(2, 1, '{make(OP_STA, 1)});
    swap_ready_from[2]  = first;
    swap_ready_until[2] = first + 10;
    stop_at[0].push_back(first + 1);
    stop_at[1].push_back(first + 1);
    stop_at[2].push_back(first + 2);

    run_until(first + 3 + LDrain + 5);

    expect_starts(0, '{first});
    expect_end(0, first, first + 2, first + 2, CH_STOPPED);
    expect_value("announces", 0, announces[0].size(), 1);
    if (announces[0].size() == 1) begin
      expect_value("announce cycle", 0, announces[0][0].cycle, first + 2 - LAnn);
    end
    expect_cuts(0, '{first + 3});

    expect_starts(1, '{first});
    expect_end(1, first, first + 2, first + 2, CH_STOPPED);
    expect_events(1, '{});
    expect_value("late pulses", 1, late_at[1].size(), 0);

    expect_starts(2, '{first});
    expect_end(2, first, first + 3, first + 3, CH_STOPPED);
    expect_value("restarts", 2, restart_at[2].size(), 1);
    expect_value("swaps", 2, swap_at[2].size(), 0);
  endtask

  // ===========================================================================
  // Announcements around a stop
  // ===========================================================================

  task automatic scenario_stop_announce();
    int first;

    reset_bench();
    first = cycle + 20;
    for (int unit = 0; unit < 2; unit++) begin
      void'(schedule_start(unit, first - PrimeLead));
    end

    // Both units stop in H = first + 2. The RDO starting in H + 2 is announced
    // and cut, and the one starting in H + 3 is never announced.
    load(0, 0, '{make(OP_WAIT, 4), make(OP_RDO, 5), make(OP_STA, 1)});
    load(1, 0, '{make(OP_WAIT, 5), make(OP_RDO, 5), make(OP_STA, 1)});
    stop_at[0].push_back(first + 1);
    stop_at[1].push_back(first + 1);

    run_until(first + 3 + LDrain + 5);

    expect_starts(0, '{first});
    expect_end(0, first, first + 2, first + 2, CH_STOPPED);
    expect_value("announces", 0, announces[0].size(), 1);
    if (announces[0].size() == 1) begin
      expect_value("announce cycle", 0, announces[0][0].cycle, first + 4 - LAnn);
    end
    expect_cuts(0, '{first + 3});

    expect_starts(1, '{first});
    expect_end(1, first, first + 2, first + 2, CH_STOPPED);
    expect_value("announces", 1, announces[1].size(), 0);
    expect_cuts(1, '{first + 3});
  endtask

  // ===========================================================================
  // END and bank swap
  // ===========================================================================

  task automatic scenario_swap();
    int first;

    reset_bench();
    first = cycle + 20;
    for (int unit = 0; unit < Units; unit++) begin
      void'(schedule_start(unit, first - PrimeLead));
    end

    // ready before the END, ready from the END cycle on, ready withdrawn in it
    load(0, 0, '{make(OP_STA, 2), make(OP_END, LSwap)});
    load(0, 1, '{make(OP_STA, 3), make(OP_WAIT, 2), make(OP_END, LSwap + 1)});
    swap_ready_from[0]  = first - 5;
    swap_ready_until[0] = first + 3;
    load(1, 0, '{make(OP_WAIT, 5), make(OP_END, LSwap)});
    load(1, 1, '{make(OP_STA, 1), make(OP_END, LSwap)});
    swap_ready_from[1]  = first + 5;
    swap_ready_until[1] = first + 6;
    load(2, 0, '{make(OP_WAIT, 5), make(OP_END, LSwap)});
    load(2, 1, '{make(OP_STA, 1)});
    swap_ready_from[2]  = first;
    swap_ready_until[2] = first + 5;

    run_until(first + 7 + LSwap + LDrain + 5);

    expect_starts(0, '{first, first + 2, first + 2 + LSwap, first + 5 + LSwap});
    expect_pcs(0, '{0, 1, 0, 1});
    expect_end(0, first, first + 7 + LSwap, first + 8 + LSwap, CH_DONE);
    expect_value("restarts", 0, restart_at[0].size(), 2);
    expect_value("swap count", 0, swap_at[0].size(), 1);
    if (swap_at[0].size() == 1 && restart_at[0].size() == 2) begin
      expect_value("swap cycle", 0, swap_at[0][0], first + 2);
      expect_value("restart cycle", 0, restart_at[0][1], first + 2);
    end

    expect_starts(1, '{first, first + 5, first + 5 + LSwap});
    expect_end(1, first, first + 6 + LSwap, first + 7 + LSwap, CH_DONE);
    expect_value("swap count", 1, swap_at[1].size(), 1);

    expect_starts(2, '{first});
    expect_end(2, first, first + 5, first + 6, CH_DONE);
    expect_value("swap count", 2, swap_at[2].size(), 0);
    expect_value("restarts", 2, restart_at[2].size(), 1);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    cycle  = 0;
    errors = 0;
    checks = 0;
    rst_n  = 1'b0;

    scenario_sync();
    scenario_sync_broken();
    scenario_sync_broken_edge();
    scenario_link_stop();
    scenario_bar();
    scenario_bar_race();
    scenario_halts();
    scenario_stop();
    scenario_final();
    scenario_corners();
    scenario_stop_at_start();
    scenario_stop_announce();
    scenario_swap();
    for (int run = 0; run < RandomRuns; run++) begin
      random_programs(run);
    end

    if (errors == 0) begin
      $display("PASS kq_issue_tb (%0d checks, %0d cycles)", checks, cycle);
      $finish;
    end else begin
      $display("FAIL kq_issue_tb: %0d errors in %0d checks", errors, checks);
      $fatal(1);
    end
  end

endmodule
