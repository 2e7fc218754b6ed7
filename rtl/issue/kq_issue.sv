// =============================================================================
// kq_issue.sv : timed instruction issue engine of one channel
// =============================================================================

module kq_issue
  import kq_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    // only the bound checker reads the index
    parameter int ChannelIndex = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
           kq_instr_if.sink                          instr,
           kq_ctrl_if.source                         ctrl,
           kq_start_if.channel                       start,
           kq_trig_if.channel                        trig,
           kq_bar_if.channel                         bar,
           kq_rdo_if.source                          rdo,
           kq_outcome_if.channel                     outcome,
           kq_err_if.source                          err,
    input  logic                                     stop,
    input  logic                 [ TimeoutWidth-1:0] default_timeout,
    output ch_state_e                                state,
    output err_code_e                                halt_code,
    output logic                 [ProgAddrWidth-1:0] halt_addr,
    output logic                 [ProgAddrWidth-1:0] pc,
    output logic                                     busy,
    output logic                                     late_flag_set,
    output logic                                     invalid_flag_set
);

  localparam int QueueDepth = 8;
  localparam int InstrBits = $bits(instr_t);
  localparam int DrainWidth = $clog2(LDrain);
  localparam logic [DrainWidth-1:0] DrainHalt = DrainWidth'(LDrain - 1);
  localparam logic [DrainWidth-1:0] DrainEnd = DrainWidth'(LDrain - 2);
  localparam logic [DurationWidth-1:0] SyncResume = DurationWidth'(LSync - 1);
  localparam logic [DurationWidth-1:0] BarResume = DurationWidth'(LBar);
  localparam logic [ErrDetailWidth-1:0] PastEndDetail = ErrDetailWidth'(ProgDepth);

  typedef enum logic [1:0] {
    WAIT_TIME,
    WAIT_TRIGGER,
    WAIT_BARRIER
  } wait_e;

  // ===========================================================================
  // Registers and their next values
  // ===========================================================================

  ch_state_e                      state_next;
  ch_state_e                      final_state;
  ch_state_e                      final_next;
  logic      [    DrainWidth-1:0] drain_count;
  logic      [    DrainWidth-1:0] drain_next;

  wait_e                          wait_mode;
  wait_e                          wait_next;
  logic      [ DurationWidth-1:0] remaining;
  logic      [ DurationWidth-1:0] remaining_next;
  logic                           due;
  logic                           due_next;
  logic      [TriggerIdWidth-1:0] trigger;
  logic      [TriggerIdWidth-1:0] trigger_next;
  logic                           end_started;

  logic                           failed;
  logic                           failed_next;
  err_code_e                      halt_code_next;
  logic      [ ProgAddrWidth-1:0] halt_addr_next;
  logic      [ ProgAddrWidth-1:0] pc_next;
  logic      [ ProgAddrWidth-1:0] next_pc;

  ctrl_t                          control;
  ctrl_t                          control_next;
  ctrl_t                          issued;
  logic                           rdo_start;

  logic                           event_valid;
  err_code_e                      event_code;
  logic      [ErrDetailWidth-1:0] event_detail;
  logic                           event_valid_next;
  err_code_e                      event_code_next;
  logic      [ErrDetailWidth-1:0] event_detail_next;
  logic                           err_valid;
  err_code_e                      err_code;
  logic      [ErrDetailWidth-1:0] err_detail;

  // ===========================================================================
  // Instruction queue
  // ===========================================================================

  instr_t                         head;
  logic                           queue_empty;
  logic                           queue_full;
  logic                           queue_rst_n;
  logic                           push;
  logic                           pop;
  logic                           restart;
  logic                           end_swap;
  logic                           end_done;

  assign busy = (state == CH_PRIMED) || (state == CH_RUNNING) || (state == CH_DRAINING);
  assign end_swap = end_started && instr.swap_ready;
  assign end_done = end_started && !instr.swap_ready;
  assign restart = start.prime || end_swap;

  // The queue is flushed through its synchronous reset in the restart cycle.
  assign queue_rst_n = rst_n && !restart;
  assign push = instr.valid && !queue_full;

  /* verilator lint_off PINCONNECTEMPTY */
  // the occupancy is not needed, the empty flag decides underrun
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
  // Start decision
  // ===========================================================================

  logic issuing;
  logic first;
  logic take;
  logic underrun;
  logic illegal;
  logic starts;
  logic pulse;
  logic [TimeoutWidth-1:0] timeout_value;

  // The head is read one cycle before the instruction starts, and it is
  // popped in that cycle so that one-cycle instructions can follow each other.
  assign issuing = (state == CH_RUNNING) && !end_done;
  assign first = (state == CH_PRIMED) && start.go;
  assign take = first || (issuing && (wait_mode == WAIT_TIME) && due);
  assign underrun = take && queue_empty;
  assign illegal = take && head.halt;
  assign starts = take && !queue_empty && !head.halt && !stop;
  assign pop = starts;

  assign pulse = (head.op == OP_STA) || (head.op == OP_STF) || (head.op == OP_STP) ||
      (head.op == OP_STAP) || (head.op == OP_RDO);
  assign timeout_value = (head.timeout == '0) ? default_timeout : head.timeout;

  // ===========================================================================
  // Conditions
  // ===========================================================================

  logic [ResultBitWidth-1:0] cond_bit;
  logic                      conditional;
  logic                      bit_usable;
  logic                      bit_invalid;
  logic                      bit_value;
  logic                      applies;
  logic                      cond_late;
  logic                      cond_invalid;

  // The outcome view runs one cycle ahead of the outcome register, so reading
  // it with the head decides on the register of the start cycle. A pending bit
  // counts as late.
  assign cond_bit = head.cond_bit;
  assign conditional = (head.cond_mode == COND_IF_SET) || (head.cond_mode == COND_IF_CLEAR);
  assign bit_usable = outcome.valid[cond_bit] && !outcome.pending[cond_bit] &&
      !outcome.invalid[cond_bit];
  assign bit_invalid = outcome.invalid[cond_bit] && !outcome.pending[cond_bit];
  assign bit_value = bit_usable ? outcome.value[cond_bit] : outcome.default_value[cond_bit];
  assign applies = !conditional || (bit_value == (head.cond_mode == COND_IF_SET));
  assign cond_late = starts && conditional && !bit_usable && !bit_invalid;
  assign cond_invalid = starts && conditional && !bit_usable && bit_invalid;

  // ===========================================================================
  // Waits and halts
  // ===========================================================================

  logic sync_wait;
  logic sync_edge;
  logic sync_expiry;
  logic bar_wait;
  logic bar_release;
  logic bar_member;
  logic bar_expiry;
  logic halt;
  logic stopping;
  logic stop_idle;

  assign sync_wait = issuing && (wait_mode == WAIT_TRIGGER);
  assign sync_edge = sync_wait && trig.edge_seen[trigger];
  assign sync_expiry = sync_wait && due && !sync_edge;

  assign bar_wait = issuing && (wait_mode == WAIT_BARRIER);
  assign bar_release = bar_wait && bar.release_go;
  assign bar_member = bar_wait && bar.member_failed;
  assign bar_expiry = bar_wait && bar.timed_out;

  assign halt = underrun || illegal || sync_expiry || bar_member || bar_expiry;

  // A stop in the prime cycle acts on the primed channel.
  assign stopping = stop && ((state == CH_PRIMED) || issuing || start.prime);
  assign stop_idle = stop && !busy;

  always_comb begin
    halt_addr_next = pc;
    if (underrun) begin
      halt_code_next = ERR_QUEUE_UNDERRUN;
      halt_addr_next = next_pc;
    end else if (illegal) begin
      halt_code_next = head.halt_code;
      halt_addr_next = head.pc;
    end else if (sync_expiry) begin
      halt_code_next = ERR_SYNC_TIMEOUT;
    end else if (bar_member) begin
      halt_code_next = ERR_BAR_MEMBER_HALTED;
    end else begin
      halt_code_next = ERR_BAR_TIMEOUT;
    end
  end

  // ===========================================================================
  // Barrier and readout requests
  // ===========================================================================

  assign bar.arrive = starts && (head.op == OP_BAR);
  assign bar.mask = head.bar_mask;
  assign bar.timeout = timeout_value;
  assign bar.failed = failed;

  assign rdo.announce = starts && (head.op == OP_RDO);
  assign rdo.input_sel = head.rdo_input;
  assign rdo.result_bit = head.rdo_bit;
  assign rdo.disc_set = head.rdo_disc;
  assign rdo.window = head.duration[WindowWidth-1:0];
  assign rdo.start = rdo_start;

  assign trig.waiting = (wait_mode == WAIT_TRIGGER) ? (NumTriggers'(1) << trigger) : '0;

  // ===========================================================================
  // Channel state
  // ===========================================================================

  always_comb begin
    state_next  = state;
    final_next  = final_state;
    drain_next  = drain_count - 1'b1;
    failed_next = failed;

    if (start.prime) begin
      failed_next = 1'b0;
    end
    if (halt || stopping || stop_idle) begin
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
    end else if (first) begin
      state_next = CH_RUNNING;
    end else if ((state == CH_DRAINING) && (drain_count == '0)) begin
      state_next = final_state;
    end
  end

  // ===========================================================================
  // Countdown to the next start
  // ===========================================================================

  // remaining = next start cycle minus the current cycle, and due is set in
  // the cycle where remaining is 1, so no wide compare sits in the start path.
  always_comb begin
    remaining_next = remaining - 1'b1;
    due_next       = (remaining == DurationWidth'(2));
    wait_next      = wait_mode;
    trigger_next   = trigger;

    if (starts) begin
      if (head.op == OP_SYNC) begin
        wait_next      = WAIT_TRIGGER;
        remaining_next = DurationWidth'(timeout_value);
        due_next       = (timeout_value == TimeoutWidth'(1));
        trigger_next   = head.sync_trigger;
      end else if (head.op == OP_BAR && bar.release_go) begin
        wait_next      = WAIT_TIME;
        remaining_next = BarResume;
        due_next       = (LBar == 1);
      end else if (head.op == OP_BAR) begin
        wait_next = WAIT_BARRIER;
      end else begin
        wait_next      = WAIT_TIME;
        remaining_next = head.duration;
        due_next       = (head.duration == DurationWidth'(1));
      end
    end else if (sync_edge) begin
      wait_next      = WAIT_TIME;
      remaining_next = SyncResume;
      due_next       = (LSync == 2);
    end else if (bar_release) begin
      wait_next      = WAIT_TIME;
      remaining_next = BarResume;
      due_next       = (LBar == 1);
    end

    if (state_next != CH_RUNNING) begin
      wait_next = WAIT_TIME;
    end
  end

  // ===========================================================================
  // Control word
  // ===========================================================================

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
    if (first) begin
      control_next.frames_clear = start.frames_clear;
      control_next.frame        = '0;
      control_next.amp          = '0;
    end

    if (starts) begin
      control_next.start     = 1'b1;
      control_next.run_start = first;
      if (pulse && applies) begin
        control_next.on          = !head.silent;
        control_next.frame       = head.frame;
        control_next.env_restart = !head.silent;
        control_next.env         = head.env;
        control_next.freq_upd    = head.freq_upd;
        control_next.freq        = head.freq;
        control_next.phase_upd   = head.phase_upd;
        control_next.phase_add   = head.phase_add;
        control_next.phase       = head.phase;
        if (head.amp_upd) begin
          control_next.amp = head.amp;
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
      event_detail_next = {1'b0, head.pc, cond_bit};
    end
  end

  assign err.valid  = err_valid;
  assign err.code   = err_code;
  assign err.detail = err_detail;

  // ===========================================================================
  // Program counter
  // ===========================================================================

  always_comb begin
    pc_next = pc;
    if (start.prime) begin
      pc_next = '0;
    end else if (halt) begin
      pc_next = halt_addr_next;
    end else if (starts) begin
      pc_next = head.pc;
    end
  end

  // ===========================================================================
  // Flops
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state            <= CH_IDLE;
      final_state      <= CH_IDLE;
      drain_count      <= '0;
      wait_mode        <= WAIT_TIME;
      remaining        <= '0;
      due              <= 1'b0;
      trigger          <= '0;
      end_started      <= 1'b0;
      failed           <= 1'b0;
      halt_code        <= ERR_NONE;
      halt_addr        <= '0;
      pc               <= '0;
      next_pc          <= '0;
      control          <= '0;
      rdo_start        <= 1'b0;
      late_flag_set    <= 1'b0;
      invalid_flag_set <= 1'b0;
      event_valid      <= 1'b0;
      event_code       <= ERR_NONE;
      event_detail     <= '0;
      err_valid        <= 1'b0;
      err_code         <= ERR_NONE;
      err_detail       <= '0;
    end else begin
      state            <= state_next;
      final_state      <= final_next;
      drain_count      <= drain_next;
      wait_mode        <= wait_next;
      remaining        <= remaining_next;
      due              <= due_next;
      trigger          <= trigger_next;
      end_started      <= starts && (head.op == OP_END);
      failed           <= failed_next;
      pc               <= pc_next;
      control          <= control_next;
      rdo_start        <= rdo.announce;
      late_flag_set    <= cond_late;
      invalid_flag_set <= cond_invalid;
      event_valid      <= event_valid_next;
      event_code       <= event_code_next;
      event_detail     <= event_detail_next;
      err_valid        <= event_valid;
      err_code         <= event_code;
      err_detail       <= event_detail;

      if (start.prime) begin
        halt_code <= ERR_NONE;
        halt_addr <= '0;
      end else if (halt) begin
        halt_code <= halt_code_next;
        halt_addr <= halt_addr_next;
      end

      if (restart) begin
        next_pc <= '0;
      end else if (starts) begin
        next_pc <= head.pc + 1'b1;
      end
    end
  end

  assign start.state = state;

endmodule
