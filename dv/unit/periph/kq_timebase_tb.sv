// =============================================================================
// kq_timebase_tb.sv : START, link load and register test of kq_timebase
// =============================================================================

module kq_timebase_tb;
  import kq_pkg::*;

  localparam int Cycles = 200000;
  localparam int WatchdogCycles = Cycles + 100;
  localparam int ResetCycles = 4;
  localparam int ResetPerMillion = 30;
  localparam int PhaseCycles = 4096;
  localparam int RequestGap = 3;
  localparam int MinCover = 20;
  localparam int MinAlignCover = 5;
  localparam int Words = 7;
  localparam int MaxDrain = 20;
  localparam int MaxRun = 400;
  localparam int JumpDelay = 100;
  localparam int JumpRange = 3000;
  localparam int JumpGuard = 4;
  localparam int LoadPerThousand = 30;
  localparam int StopPerThousand = 5;
  localparam int StopLag = LLinkStop - 2;

  localparam logic [15:0] Window = RegTimebaseBase;
  localparam time_t HalfRange = time_t'(1) << (TimeWidth - 1);
  localparam time_t StartLead = time_t'(LStart);
  localparam int GoLeadCycles = LAnn + 3;
  localparam time_t GoLead = time_t'(GoLeadCycles);
  localparam int ClearLag = LAnn + 1;

  typedef logic [NumChannels-1:0] channel_mask_t;
  typedef logic [NumInputs-1:0] input_mask_t;

  typedef enum int {
    PLAN_IDLE,
    PLAN_TIME_HI,
    PLAN_TIME_LO,
    PLAN_IMMEDIATE,
    PLAN_ABSOLUTE
  } plan_e;

  typedef struct {
    channel_mask_t mask;
    logic          clear;
    input_mask_t   ro_clear;
    time_t         go_time;
  } accept_t;

  typedef struct {
    err_code_e     code;
    channel_mask_t mask;
  } refusal_t;

  logic                          clk;
  logic                          rst_n;
  int                            cycle;
  int                            errors;

  time_t                         now;
  logic          [NumInputs-1:0] ro_window;
  channel_mask_t                 prime;
  channel_mask_t                 go;
  channel_mask_t                 frames_clear;
  channel_mask_t                 stop;
  input_mask_t                   ro_clear;
  ch_state_e                     state        [NumChannels];
  ch_state_e                     state_next   [NumChannels];

  kq_reg_if regs ();
  kq_start_if starts[NumChannels] ();
  kq_run_if run ();
  kq_err_if err ();
  kq_align_if align ();

  kq_timebase u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .regs     (regs),
      .starts   (starts),
      .run      (run),
      .err      (err),
      .align    (align),
      .ro_window(ro_window),
      .ro_clear (ro_clear),
      .now      (now)
  );

  for (genvar c = 0; c < NumChannels; c++) begin : g_channel
    assign starts[c].state = state[c];
    assign prime[c]        = starts[c].prime;
    assign go[c]           = starts[c].go;
    assign frames_clear[c] = starts[c].frames_clear;
    assign stop[c]         = starts[c].stop;
  end

  // The channel states move on the rising edge, like the issue engine flops.
  always @(posedge clk) begin
    state <= state_next;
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
      $display("FAIL kq_timebase_tb: watchdog expired at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // ===========================================================================
  // Reference model
  // ===========================================================================

  time_t                model_now;
  time_t                start_time;
  logic          [15:0] time_hi;
  int                   timer           [NumChannels];
  ch_state_e            final_state     [NumChannels];
  logic                 pending         [NumChannels];
  logic                 pending_clear   [NumChannels];
  input_mask_t          pending_ro      [NumChannels];
  time_t                go_time         [NumChannels];

  accept_t              accept_at       [int];
  refusal_t             refusal_at      [int];
  input_mask_t          ro_clear_at     [int];
  channel_mask_t        expect_prime;
  channel_mask_t        expect_go;
  channel_mask_t        expect_clear;
  input_mask_t          expect_ro_clear;
  logic                 expect_err;
  refusal_t             expect_refusal;
  logic                 expect_ack;
  logic          [31:0] expect_rdata;
  logic                 expect_taken;
  logic                 expect_refused;
  logic                 stop_at         [int];
  logic                 expect_stop;
  int                   load_cycle;
  bit                   start_now;
  bit                   start_last;
  bit                   start_next;
  bit                   checking;

  // host sequencer
  int                   gap;
  plan_e                plan_step;
  time_t                plan_time;
  int                   ro_percent;
  int                   start_percent;

  // coverage
  int                   cover_code      [          3];
  int                   cover_accept;
  int                   cover_go;
  int                   cover_clear;
  int                   cover_ro_clear  [  NumInputs];
  int                   cover_cancel;
  int                   cover_edge;
  int                   cover_wrap;
  int                   cover_load      [          2];
  int                   cover_align     [          3];
  int                   cover_stop;

  // time base jump
  int                   jump_at;
  int                   jump_phase;
  time_t                jump_time;

  function automatic bit is_busy(ch_state_e value);
    return value inside {CH_PRIMED, CH_RUNNING, CH_DRAINING};
  endfunction

  task automatic reset_model();
    model_now       = '0;
    start_time      = '0;
    time_hi         = '0;
    expect_prime    = '0;
    expect_go       = '0;
    expect_clear    = '0;
    expect_ro_clear = '0;
    expect_err      = 1'b0;
    expect_ack      = 1'b0;
    expect_rdata    = '0;
    expect_taken    = 1'b0;
    expect_refused  = 1'b0;
    expect_stop     = 1'b0;
    load_cycle      = -10;
    start_now       = 1'b0;
    start_last      = 1'b0;
    plan_step       = PLAN_IDLE;
    gap             = RequestGap;
    jump_at         = (cycle < ResetCycles || $urandom_range(1) == 0) ? cycle + JumpDelay : -1;
    accept_at.delete();
    ro_clear_at.delete();
    refusal_at.delete();
    stop_at.delete();
    for (int c = 0; c < NumChannels; c++) begin
      state_next[c]    = CH_IDLE;
      timer[c]         = 0;
      final_state[c]   = CH_DONE;
      pending[c]       = 1'b0;
      pending_clear[c] = 1'b0;
      pending_ro[c]    = '0;
    end
  endtask

  // Distance of T from t_C, on both sides of every refusal boundary
  function automatic time_t draw_lead();
    case ($urandom_range(
        9
    ))
      0: return -time_t'($urandom_range(0, 100));
      1: return time_t'($urandom_range(1, LStart - 1));
      2: return StartLead - 1'b1;
      3: return StartLead;
      4: return StartLead + 1'b1;
      5: return HalfRange - time_t'($urandom_range(1, 2));
      6: return HalfRange + time_t'($urandom_range(0, 2));
      7: return time_t'({$urandom, $urandom});
      default: return time_t'($urandom_range(LStart, MaxRun));
    endcase
  endfunction

  task automatic check_outputs();
    logic [NumChannels-1:0] busy;
    logic [NumChannels-1:0] halted;
    logic [NumChannels-1:0] done;
    logic [NumChannels-1:0] stopped;

    for (int c = 0; c < NumChannels; c++) begin
      busy[c]    = is_busy(state[c]);
      halted[c]  = state[c] == CH_HALTED;
      done[c]    = state[c] == CH_DONE;
      stopped[c] = state[c] == CH_STOPPED;
    end
    if (now !== model_now) begin
      $display("FAIL cycle %0d: now %0d, expected %0d", cycle, now, model_now);
      errors++;
    end
    if (prime !== expect_prime || go !== expect_go || frames_clear !== expect_clear) begin
      $display("FAIL cycle %0d: prime %b go %b clear %b, expected %b %b %b", cycle, prime, go,
               frames_clear, expect_prime, expect_go, expect_clear);
      errors++;
    end
    if (ro_clear !== expect_ro_clear) begin
      $display("FAIL cycle %0d: readout clear %b with go %b, expected %b", cycle, ro_clear, go,
               expect_ro_clear);
      errors++;
    end
    if (run.busy !== busy || run.halted !== halted || run.done !== done ||
        run.stopped !== stopped) begin
      $display("FAIL cycle %0d: run summary %b %b %b %b", cycle, run.busy, run.halted, run.done,
               run.stopped);
      errors++;
    end
    if (err.valid !== expect_err || (expect_err && (err.code !== expect_refusal.code ||
        err.detail !== ErrDetailWidth'(expect_refusal.mask)))) begin
      $display("FAIL cycle %0d: err %b code %h detail %h, expected %b %h %h", cycle, err.valid,
               err.code, err.detail, expect_err, expect_refusal.code, expect_refusal.mask);
      errors++;
    end
    if (align.taken !== expect_taken || align.refused !== expect_refused) begin
      $display("FAIL cycle %0d: load taken %b refused %b, expected %b %b", cycle, align.taken,
               align.refused, expect_taken, expect_refused);
      errors++;
    end
    if (stop !== {NumChannels{expect_stop}}) begin
      $display("FAIL cycle %0d: link stop %b, expected %b", cycle, stop, expect_stop);
      errors++;
    end
    if (regs.ack !== expect_ack || (expect_ack && (regs.rdata !== expect_rdata ||
        regs.error !== 1'b0))) begin
      $display("FAIL cycle %0d: ack %b rdata %h, expected ack %b rdata %h", cycle, regs.ack,
               regs.rdata, expect_ack, expect_rdata);
      errors++;
    end
  endtask

  // ===========================================================================
  // Host requests
  // ===========================================================================

  // An absolute START is planned as three requests (START_TIME_HI, _LO and
  // START), so T is known relative to the cycle the START will be accepted.
  task automatic draw_request();
    int word;

    regs.valid = 1'b0;
    regs.write = 1'b0;
    regs.addr  = Window;
    regs.wdata = $urandom;
    if (gap < RequestGap || jump_phase != 0) begin
      return;
    end

    if (plan_step == PLAN_IDLE && $urandom_range(99) < start_percent) begin
      plan_step = ($urandom_range(1) == 0) ? PLAN_TIME_HI : PLAN_IMMEDIATE;
      plan_time = model_now + time_t'(2 * RequestGap - 1) + draw_lead();
    end

    case (plan_step)
      PLAN_TIME_HI: begin
        regs.valid = 1'b1;
        regs.write = 1'b1;
        regs.addr  = Window | 16'(RegStartTimeHi);
        regs.wdata = {16'($urandom_range(65535)), plan_time[47:32]};
        plan_step  = PLAN_TIME_LO;
      end
      PLAN_TIME_LO: begin
        regs.valid = 1'b1;
        regs.write = 1'b1;
        regs.addr  = Window | 16'(RegStartTimeLo);
        regs.wdata = plan_time[31:0];
        plan_step  = PLAN_ABSOLUTE;
      end
      PLAN_IMMEDIATE, PLAN_ABSOLUTE: begin
        regs.valid = 1'b1;
        regs.write = 1'b1;
        regs.addr = Window | 16'(RegStartCmd);
        regs.wdata = $urandom;
        regs.wdata[7:0] = ($urandom_range(3) == 0) ? 8'($urandom) :
            8'($urandom & $urandom & $urandom);
        regs.wdata[StartAbsoluteBit] = plan_step == PLAN_ABSOLUTE;
        plan_step = PLAN_IDLE;
      end
      default: begin
        if ($urandom_range(3) == 0) begin
          word       = $urandom_range(0, Words + 1);
          regs.valid = 1'b1;
          regs.write = $urandom_range(4) == 0;
          if (word == int'(RegStartCmd[7:2]) && regs.write) begin
            regs.write = 1'b0;
          end
          if (word >= Words) begin
            regs.addr = Window | 16'(4 * $urandom_range(Words, 63));
          end else begin
            regs.addr = Window | 16'(4 * word) | 16'($urandom_range(3));
          end
        end
      end
    endcase
  endtask

  // ===========================================================================
  // Stimulus and model step
  // ===========================================================================

  initial begin
    logic          [ 7:0] offset;
    logic          [31:0] read_value;
    time_t                lead;
    channel_mask_t        claimed;
    channel_mask_t        mask;
    logic                 absolute;
    logic                 clear;
    logic                 ro_conflict;
    err_code_e            code;
    accept_t              accepted;
    refusal_t             refusal;

    checking        = 1'b0;
    ro_window       = '0;
    ro_percent      = 0;
    start_percent   = 50;
    cover_code      = '{0, 0, 0};
    cover_accept    = 0;
    cover_go        = 0;
    cover_clear     = 0;
    cover_ro_clear  = '{0, 0};
    cover_cancel    = 0;
    cover_edge      = 0;
    cover_wrap      = 0;
    cover_load      = '{0, 0};
    cover_align     = '{0, 0, 0};
    cover_stop      = 0;
    jump_phase      = 0;
    align.load      = 1'b0;
    align.load_time = '0;
    align.stop      = 1'b0;
    regs.valid      = 1'b0;
    regs.write      = 1'b0;
    regs.addr       = '0;
    regs.wdata      = '0;
    regs.wstrb      = '1;
    reset_model();

    forever begin
      @(negedge clk);
      if (checking) begin
        check_outputs();
      end

      rst_n = !(cycle < ResetCycles || $urandom_range(999999) < ResetPerMillion);

      // The time base is forced near the wrap for two cycles, with the
      // assertions off and no request on the bus while it holds still.
      if (jump_phase == 2) begin
        $asserton(0, u_dut);
        jump_phase = 0;
      end
      if (jump_phase == 1) begin
        release u_dut.now;
        jump_phase = 2;
      end
      if (rst_n && cycle == jump_at) begin
        jump_time = time_t'('1) - time_t'($urandom_range(JumpRange / 6, JumpRange));
        $assertoff(0, u_dut);
        force u_dut.now = jump_time;
        model_now  = jump_time;
        jump_phase = 1;
      end

      if (cycle % PhaseCycles == 0) begin
        ro_percent    = ($urandom_range(2) == 0) ? $urandom_range(0, 50) : 0;
        start_percent = ($urandom_range(3) == 0) ? $urandom_range(1, 4) : $urandom_range(10, 90);
      end
      ro_window = ($urandom_range(99) < ro_percent) ? NumInputs'($urandom) : '0;

      gap++;
      draw_request();
      if (!rst_n) begin
        regs.valid = 1'b0;
      end
      if (regs.valid) begin
        gap = 0;
      end

      // Link load and stop, kept clear of the forced time base. Some loads are
      // placed next to a START request.
      start_last = start_now;
      start_now = regs.valid && regs.write && regs.addr[7:2] == RegStartCmd[7:2];
      start_next = (plan_step == PLAN_IMMEDIATE || plan_step == PLAN_ABSOLUTE) &&
          gap + 1 >= RequestGap;
      align.load = rst_n && jump_phase == 0 && (jump_at < 0 || cycle < jump_at - JumpGuard ||
                                                cycle > jump_at + JumpGuard) &&
          ($urandom_range(999) < LoadPerThousand ||
          ((start_now || start_last || start_next) && $urandom_range(1) == 0));
      align.load_time = ($urandom_range(1) == 0) ? model_now + time_t'($urandom_range(0, 3)) :
          time_t'({$urandom, $urandom});
      align.stop = rst_n && $urandom_range(999) < StopPerThousand;

      if (!rst_n) begin
        reset_model();
        checking = 1'b1;
        continue;
      end

      // Load judged on the state of this cycle
      expect_taken   = 1'b0;
      expect_refused = 1'b0;
      if (align.load) begin
        expect_taken = 1'b1;
        for (int c = 0; c < NumChannels; c++) begin
          if (is_busy(state[c]) || prime[c] || pending[c]) begin
            expect_taken = 1'b0;
          end
        end
        if (ro_window != '0) begin
          expect_taken = 1'b0;
        end
        expect_refused = !expect_taken;
        cover_load[expect_taken?0 : 1]++;
      end

      // A START requested in the cycle before the load is refused after all.
      if (expect_taken) begin
        load_cycle = cycle;
        if (accept_at.exists(cycle + 1)) begin
          refusal.code = ERR_START_ALIGN;
          refusal.mask = accept_at[cycle+1].mask;
          refusal_at[cycle+2] = refusal;
          accept_at.delete(cycle + 1);
          cover_align[0]++;
        end else if (refusal_at.exists(cycle + 2)) begin
          refusal_at[cycle+2].code = ERR_START_ALIGN;
          cover_align[0]++;
        end
      end

      if (align.stop) begin
        stop_at[cycle+StopLag] = 1'b1;
        cover_stop++;
      end
      expect_stop = stop_at.exists(cycle + 1);
      if (expect_stop) begin
        stop_at.delete(cycle + 1);
      end

      // Register response and START decision
      expect_ack   = 1'b0;
      expect_rdata = '0;
      if (regs.valid) begin
        offset = {regs.addr[7:2], 2'b00};
        read_value = '0;
        expect_ack = offset inside {RegTimeLo, RegTimeHi, RegStartTimeLo, RegStartTimeHi,
                                    RegStartCmd, RegChanSummary};
        case (offset)
          RegTimeLo:      read_value = model_now[31:0];
          RegTimeHi:      read_value = 32'(time_hi);
          RegStartTimeLo: read_value = start_time[31:0];
          RegStartTimeHi: read_value = 32'(start_time[47:32]);
          RegChanSummary: begin
            for (int c = 0; c < NumChannels; c++) begin
              read_value[c]    = is_busy(state[c]);
              read_value[8+c]  = state[c] == CH_HALTED;
              read_value[16+c] = state[c] == CH_DONE;
              read_value[24+c] = state[c] == CH_STOPPED;
            end
          end
          default:        read_value = '0;
        endcase
        if (!regs.write) begin
          expect_rdata = read_value;
          if (offset == RegTimeLo) begin
            time_hi = model_now[47:32];
          end
        end else if (offset == RegStartTimeLo) begin
          start_time[31:0] = regs.wdata;
        end else if (offset == RegStartTimeHi) begin
          start_time[47:32] = regs.wdata[15:0];
        end else if (offset == RegStartCmd) begin
          mask        = regs.wdata[7:0];
          absolute    = regs.wdata[StartAbsoluteBit];
          clear       = regs.wdata[StartClearBit];
          ro_conflict = |(regs.wdata[StartRoClearLsb+:NumInputs] & ro_window);
          claimed     = prime;
          for (int c = 0; c < NumChannels; c++) begin
            claimed[c] |= is_busy(state[c]);
          end
          lead = start_time - (model_now - 1'b1);
          if (absolute && (lead == StartLead || lead == StartLead - 1'b1)) begin
            cover_edge++;
          end
          code = ERR_NONE;
          if (load_cycle == cycle) begin
            code = ERR_START_ALIGN;
            cover_align[1]++;
          end else if ((mask & claimed) != '0) begin
            code = ERR_START_BUSY;
            cover_code[0]++;
          end else if (absolute && $signed(lead) < $signed(StartLead)) begin
            code = ERR_START_TIME;
            cover_code[1]++;
          end else if (ro_conflict) begin
            code = ERR_START_RO_CLEAR;
            cover_code[2]++;
          end
          if (load_cycle == cycle - 1) begin
            cover_align[2]++;
          end
          if (code == ERR_NONE) begin
            accepted.mask = mask;
            accepted.clear = clear;
            accepted.ro_clear = regs.wdata[StartRoClearLsb+:NumInputs];
            accepted.go_time = (absolute ? start_time : model_now + StartLead - 1'b1) - GoLead;
            accept_at[cycle+2] = accepted;
            cover_accept++;
          end else begin
            refusal.code = code;
            refusal.mask = mask;
            refusal_at[cycle+3] = refusal;
          end
        end
      end

      // Prime and refusal due next cycle
      expect_prime = '0;
      if (accept_at.exists(cycle + 1)) begin
        expect_prime = accept_at[cycle+1].mask;
      end
      expect_err = refusal_at.exists(cycle + 1);
      if (expect_err) begin
        expect_refusal = refusal_at[cycle+1];
        refusal_at.delete(cycle + 1);
      end

      // Go due next cycle, from the pending entries of this cycle
      expect_go = '0;
      for (int c = 0; c < NumChannels; c++) begin
        if (pending[c] && state[c] == CH_PRIMED && model_now == go_time[c]) begin
          expect_go[c] = 1'b1;
          pending[c]   = 1'b0;
        end
      end
      // The readout clear follows go by L_ANN+1 cycles.
      expect_clear = '0;
      for (int c = 0; c < NumChannels; c++) begin
        expect_clear[c] = expect_go[c] && pending_clear[c];
        if (expect_go[c]) begin
          ro_clear_at[cycle+1+ClearLag] = (ro_clear_at.exists(cycle + 1 + ClearLag) ?
                                           ro_clear_at[cycle+1+ClearLag] : '0) | pending_ro[c];
        end
      end
      expect_ro_clear = '0;
      if (ro_clear_at.exists(cycle + 1)) begin
        expect_ro_clear = ro_clear_at[cycle+1];
        ro_clear_at.delete(cycle + 1);
      end
      if (accept_at.exists(cycle)) begin
        accepted = accept_at[cycle];
        accept_at.delete(cycle);
        for (int c = 0; c < NumChannels; c++) begin
          if (accepted.mask[c]) begin
            pending[c]       = 1'b1;
            pending_clear[c] = accepted.clear;
            pending_ro[c]    = accepted.ro_clear;
            go_time[c]       = accepted.go_time;
          end
        end
      end

      for (int i = 0; i < NumInputs; i++) begin
        cover_ro_clear[i] += int'(ro_clear[i]);
      end

      // Channels, as the issue engines would move them
      for (int c = 0; c < NumChannels; c++) begin
        state_next[c] = state[c];
        case (state[c])
          CH_PRIMED: begin
            if (go[c]) begin
              state_next[c] = CH_RUNNING;
              timer[c] = $urandom_range(1, MaxRun);
              cover_go++;
              if (frames_clear[c]) begin
                cover_clear++;
              end
            end else if ($urandom_range(999) == 0) begin
              state_next[c]  = CH_DRAINING;
              timer[c]       = $urandom_range(1, MaxDrain);
              final_state[c] = CH_STOPPED;
              cover_cancel++;
            end
          end
          CH_RUNNING: begin
            timer[c]--;
            if (timer[c] == 0) begin
              state_next[c]  = CH_DRAINING;
              timer[c]       = $urandom_range(1, MaxDrain);
              final_state[c] = ch_state_e'($urandom_range(int'(CH_DONE), int'(CH_STOPPED)));
            end
          end
          CH_DRAINING: begin
            timer[c]--;
            if (timer[c] == 0) begin
              state_next[c] = final_state[c];
            end
          end
          default: begin
            if (prime[c]) begin
              state_next[c] = CH_PRIMED;
            end
          end
        endcase
      end

      if (model_now == '1) begin
        cover_wrap++;
      end
      if (expect_taken) begin
        model_now = align.load_time;
      end else if (jump_phase != 1) begin
        model_now = model_now + 1'b1;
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

    $display("accepted %0d, refused busy %0d time %0d ro_clear %0d", cover_accept, cover_code[0],
             cover_code[1], cover_code[2]);
    $display("go %0d, with clear %0d, cancelled %0d, at the time limit %0d, wraps %0d", cover_go,
             cover_clear, cover_cancel, cover_edge, cover_wrap);
    $display("readout clears %0d and %0d", cover_ro_clear[0], cover_ro_clear[1]);
    $display("loads taken %0d refused %0d, STARTs before %0d in %0d after %0d, stops %0d",
             cover_load[0], cover_load[1], cover_align[0], cover_align[1], cover_align[2],
             cover_stop);
    if (cover_accept < MinCover || cover_code[0] < MinCover || cover_code[1] < MinCover ||
        cover_code[2] < MinCover || cover_go < MinCover || cover_clear < MinCover ||
        cover_cancel < MinCover || cover_edge < MinCover || cover_wrap == 0 ||
        cover_ro_clear[0] < MinCover || cover_ro_clear[1] < MinCover ||
        cover_load[0] < MinCover || cover_load[1] < MinCover || cover_align[0] < MinAlignCover ||
        cover_align[1] < MinAlignCover || cover_align[2] < MinAlignCover || cover_stop < MinCover) begin
      $display("FAIL kq_timebase_tb: coverage below %0d", MinCover);
      errors++;
    end

    if (errors == 0) begin
      $display("PASS kq_timebase_tb (%0d cycles)", cycle);
      $finish;
    end else begin
      $display("FAIL kq_timebase_tb: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
