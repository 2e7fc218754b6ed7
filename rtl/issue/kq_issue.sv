// =============================================================================
// kq_issue.sv : timed instruction issue engine of one channel
// =============================================================================

module kq_issue
  import kq_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the bound checker reads the index
    input  logic                 [ChannelIdWidth-1:0] channel_index,
    /* verilator lint_on UNUSEDSIGNAL */
           kq_instr_if.sink                           instr,
           kq_ctrl_if.source                          ctrl,
           kq_start_if.channel                        start,
           kq_trig_if.channel                         trig,
           kq_bar_if.channel                          bar,
           kq_rdo_if.source                           rdo,
           kq_outcome_if.channel                      outcome,
           kq_err_if.source                           err,
    input  logic                                      stop,
    input  logic                 [  TimeoutWidth-1:0] default_timeout,
    output ch_state_e                                 state,
    output err_code_e                                 halt_code,
    output logic                 [ ProgAddrWidth-1:0] halt_addr,
    output logic                 [ ProgAddrWidth-1:0] pc,
    output logic                                      busy,
    output logic                                      late_flag_set,
    output logic                                      invalid_flag_set
);

  // ===========================================================================
  // Timing
  // ===========================================================================

  // Decisions are taken Lead cycles before the start cycle and the words pass
  // Stages flops before the control register.
  localparam int Lead = LAnn + 1;
  localparam int Stages = Lead - 1;

  localparam int QueueDepth = 8;
  localparam int InstrBits = $bits(instr_t);
  localparam int DrainWidth = $clog2(LDrain);
  localparam logic [DrainWidth-1:0] DrainHalt = DrainWidth'(LDrain - 1);
  localparam logic [DrainWidth-1:0] DrainEnd = DrainWidth'(LDrain - 2);
  localparam logic [ErrDetailWidth-1:0] PastEndDetail = ErrDetailWidth'(ProgDepth);

  // The edge flop of the trigger unit and the release flop of the barrier feed
  // the countdown directly. A release is seen two cycles after the last
  // arrival, because the barrier registers both arrivals and release.
  localparam int SyncResumeCycles = LSync - Lead;
  localparam int BarResumeCycles = LBar - Lead - 2;
  localparam logic [DurationWidth-1:0] SyncResume = DurationWidth'(SyncResumeCycles);
  localparam logic [DurationWidth-1:0] BarResume = DurationWidth'(BarResumeCycles);

  if (Stages < 1 || SyncResumeCycles < 1 || BarResumeCycles < 1 || LSwap < Lead + 5 ||
      LStart > 16 || LSync > 16 || LBar > 16 || LSwap > 16) begin : g_latency_check
    $error("kq_issue: L_START, L_SYNC, L_BAR or L_SWAP out of range for a lead of L_ANN + 1");
  end

  // A mark in B reaches the trigger unit in B+1, its BROKEN flop in B+2, and
  // the halt decided then takes effect in B+3.
  if (LLinkBreak != 3) begin : g_break_check
    $error("kq_issue: L_LINK_BREAK does not match the registered BROKEN bit");
  end

  typedef enum logic [1:0] {
    WAIT_TIME,
    WAIT_TRIGGER,
    WAIT_BARRIER,
    WAIT_END
  } wait_e;

  typedef struct packed {
    logic                       valid;
    logic                       halt;
    err_code_e                  halt_code;
    logic [ProgAddrWidth-1:0]   addr;
    logic                       run_start;
    logic                       frames_clear;
    logic                       pulse;
    logic                       is_sync;
    logic                       is_bar;
    logic                       is_end;
    cond_mode_e                 cond_mode;
    logic [ResultBitWidth-1:0]  cond_bit;
    logic                       silent;
    logic [FrameIdWidth-1:0]    frame;
    env_desc_t                  env;
    logic                       amp_upd;
    logic signed [AmpWidth-1:0] amp;
    logic                       freq_upd;
    logic [FreqWidth-1:0]       freq;
    logic                       phase_upd;
    logic                       phase_add;
    phase_t                     phase;
  } slot_t;

  // ===========================================================================
  // Instruction queue
  // ===========================================================================

  instr_t head;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the bound checker reads the empty flag
  logic   queue_empty;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   queue_full;
  logic   queue_rst_n;
  logic   push;
  logic   pop;
  logic   restart;
  logic   end_started;
  logic   end_swap;
  logic   end_done;

  assign busy = (state == CH_PRIMED) || (state == CH_RUNNING) || (state == CH_DRAINING);
  assign end_swap = end_started && instr.swap_ready;
  assign end_done = end_started && !instr.swap_ready;
  assign restart = start.prime || end_swap;

  // The queue is flushed through its synchronous reset in the restart cycle.
  assign queue_rst_n = rst_n && !restart;
  assign push = instr.valid && !queue_full;

  /* verilator lint_off PINCONNECTEMPTY */
  kq_fifo #(
      .Width(InstrBits),
      .Depth(QueueDepth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (queue_rst_n),
      .push     (push),
      .push_data(instr.instr),
      .full     (queue_full),
      .pop      (pop),
      .pop_data (head),
      .empty    (queue_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign instr.ready   = !queue_full;
  assign instr.restart = restart;
  assign instr.swap    = end_swap;
  assign instr.busy    = busy;

  // ===========================================================================
  // Schedule registers
  // ===========================================================================

  logic                       scheduling;
  logic                       scheduling_next;
  wait_e                      wait_mode;
  wait_e                      wait_next;
  logic  [ DurationWidth-1:0] remaining;
  logic  [ DurationWidth-1:0] remaining_next;
  logic                       due;
  logic                       due_next;
  logic  [TriggerIdWidth-1:0] trigger;
  logic                       go;
  logic                       go_clear;
  logic                       sync_live;
  slot_t                      slots           [1:Stages];
  slot_t                      decided;

  // ===========================================================================
  // Schedule decision, Lead cycles before the start
  // ===========================================================================

  logic                       first;
  logic                       take;
  logic                       illegal;
  logic                       starts;
  logic                       stopping;
  logic                       stop_idle;
  logic                       head_pulse;
  logic  [  TimeoutWidth-1:0] timeout_value;

  // Go is registered here, so the time base sends it one cycle before the
  // first decision. A stop is the only kill that can meet a decision, because
  // the other halts come from a wait or from a word already decided.
  // The queue is never empty at a decision, because fetch delivers a word
  // every cycle after a restart and L_START and L_SWAP cover the refill.
  assign first = (state == CH_PRIMED) && go;
  assign take = (first || (scheduling && (wait_mode == WAIT_TIME) && due)) && !stopping;
  assign illegal = take && head.halt;
  assign starts = take && !head.halt;
  assign pop = starts;

  assign head_pulse = (head.op == OP_STA) || (head.op == OP_STF) || (head.op == OP_STP) ||
      (head.op == OP_STAP) || (head.op == OP_RDO);
  assign timeout_value = (head.timeout == '0) ? default_timeout : head.timeout;

  always_comb begin
    decided              = '0;
    decided.valid        = take;
    decided.halt         = illegal;
    decided.halt_code    = head.halt_code;
    decided.addr         = head.pc;
    decided.run_start    = first;
    decided.frames_clear = first && go_clear;
    decided.pulse        = head_pulse;
    decided.is_sync      = head.op == OP_SYNC;
    decided.is_bar       = head.op == OP_BAR;
    decided.is_end       = head.op == OP_END;
    decided.cond_mode    = head.cond_mode;
    decided.cond_bit     = head.cond_bit;
    decided.silent       = head.silent;
    decided.frame        = head.frame;
    decided.env          = head.env;
    decided.amp_upd      = head.amp_upd;
    decided.amp          = head.amp;
    decided.freq_upd     = head.freq_upd;
    decided.freq         = head.freq;
    decided.phase_upd    = head.phase_upd;
    decided.phase_add    = head.phase_add;
    decided.phase        = head.phase;
  end

  // ===========================================================================
  // Start cycle view
  // ===========================================================================

  slot_t word;
  logic  word_start;
  logic  word_halt;
  logic  sync_refused;

  // A SYNC on a line already marked broken halts in its own start cycle.
  assign word = slots[Stages];
  assign sync_refused = word.valid && !word.halt && word.is_sync && trig.broken[trigger];
  assign word_start = word.valid && !word.halt && !sync_refused;
  assign word_halt = word.valid && word.halt;

  // ===========================================================================
  // Conditions
  // ===========================================================================

  logic conditional;
  logic bit_usable;
  logic bit_invalid;
  logic bit_value;
  logic applies;
  logic cond_late;
  logic cond_invalid;

  // The outcome view runs one cycle ahead of the outcome register, so reading
  // it in the cycle before the start decides on the register of the start
  // cycle. A pending bit counts as late.
  assign conditional = (word.cond_mode == COND_IF_SET) || (word.cond_mode == COND_IF_CLEAR);
  assign bit_usable = outcome.valid[word.cond_bit] && !outcome.pending[word.cond_bit] &&
      !outcome.invalid[word.cond_bit];
  assign bit_invalid = outcome.invalid[word.cond_bit] && !outcome.pending[word.cond_bit];
  assign bit_value = bit_usable ? outcome.value[word.cond_bit] :
      outcome.default_value[word.cond_bit];
  assign applies = !conditional || (bit_value == (word.cond_mode == COND_IF_SET));
  assign cond_late = word_start && !stopping && conditional && !bit_usable && !bit_invalid;
  assign cond_invalid = word_start && !stopping && conditional && !bit_usable && bit_invalid;

  // ===========================================================================
  // Waits and halts
  // ===========================================================================

  logic sync_wait;
  logic sync_edge;
  logic sync_expiry;
  logic sync_broken;
  logic bar_wait;
  logic bar_release;
  logic bar_member;
  logic bar_expiry;
  logic halt;
  logic kill;
  logic flush;

  // A SYNC counts edges from its start cycle on, although the schedule reached
  // it Lead cycles earlier.
  assign sync_wait = (wait_mode == WAIT_TRIGGER) && sync_live;
  assign sync_edge = sync_wait && trig.edge_seen[trigger];
  assign sync_expiry = sync_wait && due && !trig.edge_seen[trigger];
  assign sync_broken = sync_wait && trig.broken[trigger] && !trig.edge_seen[trigger];

  assign bar_wait = wait_mode == WAIT_BARRIER;
  assign bar_release = bar_wait && bar.release_go;
  assign bar_member = bar_wait && bar.member_failed;
  assign bar_expiry = bar_wait && bar.timed_out;

  assign halt = word_halt || sync_refused || sync_broken || sync_expiry || bar_member || bar_expiry;

  // A stop in the prime cycle acts on the primed channel. The link stop only
  // acts on a busy channel.
  assign stopping = (stop || start.stop) &&
      ((state == CH_PRIMED) || ((state == CH_RUNNING) && !end_done) || start.prime);
  assign stop_idle = stop && !busy;
  assign kill = halt || stopping;

  // A SYNC or BAR halt only comes while the line is empty, so the flush leaves
  // the trigger and barrier inputs out of its wide fan-out.
  assign flush = word_halt || stopping;

  /* verilator lint_off UNUSEDSIGNAL */
  // only the bound checker reads the line state
  logic line_busy;

  always_comb begin
    line_busy = 1'b0;
    for (int stage = 1; stage <= Stages; stage++) begin
      line_busy = line_busy || slots[stage].valid;
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Countdown to the next decision
  // ===========================================================================

  // remaining = next decision cycle minus the current cycle, and due is set in
  // the cycle where remaining is 1, so no wide compare sits in the start path.
  always_comb begin
    scheduling_next = scheduling;
    remaining_next  = remaining - 1'b1;
    due_next        = (remaining == DurationWidth'(2));
    wait_next       = wait_mode;

    if (starts) begin
      scheduling_next = 1'b1;
      if (head.op == OP_SYNC) begin
        wait_next      = WAIT_TRIGGER;
        remaining_next = DurationWidth'(timeout_value) + DurationWidth'(LAnn);
        due_next       = 1'b0;
      end else if (head.op == OP_BAR) begin
        wait_next = WAIT_BARRIER;
      end else begin
        wait_next      = (head.op == OP_END) ? WAIT_END : WAIT_TIME;
        remaining_next = head.duration;
        due_next       = (head.duration == DurationWidth'(1));
      end
    end else if (sync_edge) begin
      wait_next      = WAIT_TIME;
      remaining_next = SyncResume;
      due_next       = (SyncResumeCycles == 1);
    end else if (bar_release) begin
      wait_next      = WAIT_TIME;
      remaining_next = BarResume;
      due_next       = (BarResumeCycles == 1);
    end else if (end_swap && wait_mode == WAIT_END) begin
      wait_next = WAIT_TIME;
    end

    if (illegal || kill || end_done || start.prime) begin
      scheduling_next = 1'b0;
    end
    if (!scheduling_next) begin
      wait_next = WAIT_TIME;
    end
  end

  // ===========================================================================
  // Barrier, trigger and readout ports
  // ===========================================================================

  assign trig.waiting = sync_live ? (NumTriggers'(1) << trigger) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bar.arrive     <= 1'b0;
      bar.mask       <= '0;
      bar.timeout    <= '0;
      rdo.announce   <= 1'b0;
      rdo.input_sel  <= 1'b0;
      rdo.result_bit <= '0;
      rdo.disc_set   <= '0;
      rdo.window     <= '0;
    end else begin
      bar.arrive   <= word_start && word.is_bar && !stopping;
      rdo.announce <= starts && (head.op == OP_RDO);
      if (starts && head.op == OP_BAR) begin
        bar.mask    <= head.bar_mask;
        bar.timeout <= timeout_value;
      end
      if (starts && head.op == OP_RDO) begin
        rdo.input_sel  <= head.rdo_input;
        rdo.result_bit <= head.rdo_bit;
        rdo.disc_set   <= head.rdo_disc;
        rdo.window     <= head.duration[WindowWidth-1:0];
      end
    end
  end

  // ===========================================================================
  // Channel state
  // ===========================================================================

  ch_state_e                     state_next;
  ch_state_e                     final_state;
  ch_state_e                     final_next;
  logic      [   DrainWidth-1:0] drain_count;
  logic      [   DrainWidth-1:0] drain_next;
  logic                          failed;
  logic                          failed_next;
  logic                          killed;
  err_code_e                     halt_code_next;
  logic      [ProgAddrWidth-1:0] halt_addr_next;
  logic      [ProgAddrWidth-1:0] pc_next;

  always_comb begin
    halt_addr_next = pc;
    halt_code_next = ERR_BAR_TIMEOUT;
    if (word_halt) begin
      halt_code_next = word.halt_code;
      halt_addr_next = word.addr;
    end else if (sync_refused) begin
      halt_code_next = ERR_SYNC_BROKEN;
      halt_addr_next = word.addr;
    end else if (sync_broken) begin
      halt_code_next = ERR_SYNC_BROKEN;
    end else if (sync_expiry) begin
      halt_code_next = ERR_SYNC_TIMEOUT;
    end else if (bar_member) begin
      halt_code_next = ERR_BAR_MEMBER_HALTED;
    end
  end

  always_comb begin
    state_next  = state;
    final_next  = final_state;
    drain_next  = drain_count - 1'b1;
    failed_next = failed;

    if (start.prime) begin
      failed_next = 1'b0;
    end
    if (kill || stop_idle) begin
      failed_next = 1'b1;
    end

    if (halt) begin
      state_next = CH_DRAINING;
      final_next = CH_HALTED;
      drain_next = DrainHalt;
    end else if (stopping) begin
      state_next = CH_DRAINING;
      final_next = CH_STOPPED;
      drain_next = DrainHalt;
    end else if (end_done) begin
      // the END cycle itself is the first zero cycle
      state_next = CH_DRAINING;
      final_next = CH_DONE;
      drain_next = DrainEnd;
    end else if (start.prime) begin
      state_next = CH_PRIMED;
    end else if (stop_idle) begin
      state_next = CH_STOPPED;
    end else if ((state == CH_PRIMED) && word_start && word.run_start) begin
      state_next = CH_RUNNING;
    end else if ((state == CH_DRAINING) && (drain_count == '0)) begin
      state_next = final_state;
    end
  end

  always_comb begin
    pc_next = pc;
    if (start.prime) begin
      pc_next = '0;
    end else if (halt) begin
      pc_next = halt_addr_next;
    end else if (word_start && !stopping) begin
      pc_next = word.addr;
    end
  end

  // ===========================================================================
  // Control word
  // ===========================================================================

  ctrl_t control;
  ctrl_t control_next;
  ctrl_t issued;

  always_comb begin
    control_next              = control;
    control_next.active       = (state_next == CH_RUNNING);
    control_next.start        = 1'b0;
    control_next.run_start    = 1'b0;
    control_next.frames_clear = 1'b0;
    control_next.freq_upd     = 1'b0;
    control_next.phase_upd    = 1'b0;
    control_next.env_restart  = 1'b0;

    // run context
    if (word.valid && word.run_start) begin
      control_next.frames_clear = word.frames_clear;
      control_next.frame        = '0;
      control_next.amp          = '0;
    end

    if (word_start && !stopping) begin
      control_next.start     = 1'b1;
      control_next.run_start = word.run_start;
      if (word.pulse && applies) begin
        control_next.on          = !word.silent;
        control_next.frame       = word.frame;
        control_next.env_restart = !word.silent;
        control_next.env         = word.env;
        control_next.freq_upd    = word.freq_upd;
        control_next.freq        = word.freq;
        control_next.phase_upd   = word.phase_upd;
        control_next.phase_add   = word.phase_add;
        control_next.phase       = word.phase;
        if (word.amp_upd) begin
          control_next.amp = word.amp;
        end
      end
    end

    if (state_next != CH_RUNNING) begin
      control_next.on = 1'b0;
    end
  end

  // An END without a completed swap ends the run in its own start cycle, and
  // swap_ready is only known in that cycle, so the flags pass one gate here.
  always_comb begin
    issued           = control;
    issued.active    = control.active && !end_done;
    issued.start     = control.start && !end_done;
    issued.run_start = control.run_start && !end_done;
  end

  assign ctrl.ctrl = issued;

  // ===========================================================================
  // Error events
  // ===========================================================================

  logic                           event_valid;
  err_code_e                      event_code;
  logic      [ErrDetailWidth-1:0] event_detail;
  logic                           event_valid_next;
  err_code_e                      event_code_next;
  logic      [ErrDetailWidth-1:0] event_detail_next;

  always_comb begin
    event_valid_next  = 1'b0;
    event_code_next   = ERR_NONE;
    event_detail_next = '0;
    if (halt) begin
      event_valid_next = 1'b1;
      event_code_next = halt_code_next;
      event_detail_next = (halt_code_next == ERR_FETCH_PAST_END) ? PastEndDetail :
          ErrDetailWidth'(halt_addr_next);
    end else if (cond_late || cond_invalid) begin
      event_valid_next  = 1'b1;
      event_code_next   = cond_invalid ? ERR_COND_INVALID : ERR_COND_LATE;
      event_detail_next = {1'b0, word.addr, word.cond_bit};
    end
  end

  // ===========================================================================
  // Schedule flops
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scheduling <= 1'b0;
      wait_mode  <= WAIT_TIME;
      remaining  <= '0;
      due        <= 1'b0;
      trigger    <= '0;
      go         <= 1'b0;
      go_clear   <= 1'b0;
      sync_live  <= 1'b0;
      for (int stage = 1; stage <= Stages; stage++) begin
        slots[stage] <= '0;
      end
    end else begin
      scheduling <= scheduling_next;
      wait_mode  <= wait_next;
      remaining  <= remaining_next;
      due        <= due_next;
      go         <= start.go;
      go_clear   <= start.frames_clear;
      sync_live  <= (sync_live && !sync_edge && !kill) || (word_start && word.is_sync && !kill);

      if (starts && head.op == OP_SYNC) begin
        trigger <= head.sync_trigger;
      end

      // The line is flushed by a halt or stop, so nothing decided after the
      // halt cycle reaches the control word.
      slots[1] <= flush ? '0 : decided;
      for (int stage = 2; stage <= Stages; stage++) begin
        slots[stage] <= flush ? '0 : slots[stage-1];
      end
    end
  end

  // ===========================================================================
  // Channel flops
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state            <= CH_IDLE;
      final_state      <= CH_IDLE;
      drain_count      <= '0;
      end_started      <= 1'b0;
      failed           <= 1'b0;
      killed           <= 1'b0;
      halt_code        <= ERR_NONE;
      halt_addr        <= '0;
      pc               <= '0;
      control          <= '0;
      late_flag_set    <= 1'b0;
      invalid_flag_set <= 1'b0;
      event_valid      <= 1'b0;
      event_code       <= ERR_NONE;
      event_detail     <= '0;
      err.valid        <= 1'b0;
      err.code         <= ERR_NONE;
      err.detail       <= '0;
      rdo.cut          <= 1'b0;
    end else begin
      state            <= state_next;
      final_state      <= final_next;
      drain_count      <= drain_next;
      end_started      <= word_start && word.is_end && !stopping;
      failed           <= failed_next;
      killed           <= kill;
      pc               <= pc_next;
      control          <= control_next;
      late_flag_set    <= cond_late;
      invalid_flag_set <= cond_invalid;
      event_valid      <= event_valid_next;
      event_code       <= event_code_next;
      event_detail     <= event_detail_next;
      err.valid        <= event_valid;
      err.code         <= event_code;
      err.detail       <= event_detail;
      rdo.cut          <= killed;

      if (start.prime) begin
        halt_code <= ERR_NONE;
        halt_addr <= '0;
      end else if (halt) begin
        halt_code <= halt_code_next;
        halt_addr <= halt_addr_next;
      end
    end
  end

  assign bar.failed  = failed;
  assign start.state = state;

endmodule
