// =============================================================================
// kq_timebase.sv : global time base and START control
// =============================================================================

module kq_timebase
  import kq_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
           kq_reg_if.slave                      regs,
           kq_start_if.timebase                 starts   [NumChannels],
           kq_run_if.timebase                   run,
           kq_err_if.source                     err,
           kq_align_if.timebase                 align,
    input  logic                [NumInputs-1:0] ro_window,
    output logic                [NumInputs-1:0] ro_clear,
    output time_t                               now
);

  typedef logic [NumChannels-1:0] channel_mask_t;
  typedef logic [NumInputs-1:0] input_mask_t;

  localparam logic [5:0] WordTimeLo = RegTimeLo[7:2];
  localparam logic [5:0] WordTimeHi = RegTimeHi[7:2];
  localparam logic [5:0] WordStartTimeLo = RegStartTimeLo[7:2];
  localparam logic [5:0] WordStartTimeHi = RegStartTimeHi[7:2];
  localparam logic [5:0] WordStartCmd = RegStartCmd[7:2];
  localparam logic [5:0] WordSummary = RegChanSummary[7:2];

  // The issue engine takes its first instruction L_ANN+1 cycles before S0 and
  // registers go once more, so go leaves here in S0-L_ANN-2 and its compare
  // runs one cycle earlier. The request cycle is C+1.
  localparam int GoLead = LAnn + 3;
  localparam int ImmediateLead = GoLead + 1;
  localparam time_t ImmediateGoOffset = time_t'(LStart) - time_t'(ImmediateLead);
  localparam time_t AbsoluteGoOffset = time_t'(GoLead);

  // The readout clear still zeroes racc in S0, so its pulse comes in S0-1,
  // L_ANN+2 cycles after the compare.
  localparam int ClearDelay = LAnn + 2;
  localparam int TimeHiWidth = TimeWidth - RegDataWidth;

  // The channel acts on its stop input one cycle later, and align.stop comes
  // in X+1, so the stop leaves here in X+L_LINK_STOP-1.
  localparam int StopDelay = LLinkStop - 2;

  if (StopDelay < 1) begin : g_stop_check
    $error("kq_timebase: L_LINK_STOP too short for the registered stop");
  end

  // ===========================================================================
  // Time base
  // ===========================================================================

  time_t last_time;
  logic  load_take;

  // last_time trails now by one cycle and holds t_C during a request. A load
  // sets it to the new time of L, so a START requested in L+1 is timed on the
  // new time base.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now       <= '0;
      last_time <= '0;
    end else if (load_take) begin
      now       <= align.load_time;
      last_time <= align.load_time - 1'b1;
    end else begin
      now       <= now + 1'b1;
      last_time <= now;
    end
  end

  // ===========================================================================
  // Channel states
  // ===========================================================================

  channel_mask_t busy;
  channel_mask_t halted;
  channel_mask_t done;
  channel_mask_t stopped;
  channel_mask_t primed;

  channel_mask_t prime;
  channel_mask_t go;
  channel_mask_t frames_clear;
  logic          link_stop    [StopDelay];

  for (genvar c = 0; c < NumChannels; c++) begin : g_channel
    assign busy[c]                = starts[c].state inside {CH_PRIMED, CH_RUNNING, CH_DRAINING};
    assign halted[c]              = starts[c].state == CH_HALTED;
    assign done[c]                = starts[c].state == CH_DONE;
    assign stopped[c]             = starts[c].state == CH_STOPPED;
    assign primed[c]              = starts[c].state == CH_PRIMED;

    assign starts[c].prime        = prime[c];
    assign starts[c].go           = go[c];
    assign starts[c].frames_clear = frames_clear[c];
    assign starts[c].stop         = link_stop[StopDelay-1];
  end

  assign run.busy    = busy;
  assign run.halted  = halted;
  assign run.done    = done;
  assign run.stopped = stopped;

  // ===========================================================================
  // Register bus
  // ===========================================================================

  logic  [             5:0] word;
  logic                     read_request;
  logic                     write_request;
  logic                     start_request;
  logic                     decoded;
  logic  [RegDataWidth-1:0] read_value;
  logic  [ TimeHiWidth-1:0] time_hi;
  time_t                    start_time;

  assign word          = regs.addr[7:2];
  assign read_request  = regs.valid && !regs.write;
  assign write_request = regs.valid && regs.write;
  assign start_request = write_request && word == WordStartCmd;

  always_comb begin
    decoded    = 1'b1;
    read_value = '0;
    case (word)
      WordTimeLo:      read_value = now[RegDataWidth-1:0];
      WordTimeHi:      read_value = RegDataWidth'(time_hi);
      WordStartTimeLo: read_value = start_time[RegDataWidth-1:0];
      WordStartTimeHi: read_value = RegDataWidth'(start_time[TimeWidth-1:RegDataWidth]);
      WordStartCmd:    read_value = '0;
      WordSummary:     read_value = {stopped, done, halted, busy};
      default:         decoded = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.ack   <= 1'b0;
      regs.rdata <= '0;
      time_hi    <= '0;
      start_time <= '0;
    end else begin
      regs.ack   <= regs.valid && decoded;
      regs.rdata <= read_request ? read_value : '0;

      if (read_request && word == WordTimeLo) begin
        time_hi <= now[TimeWidth-1:RegDataWidth];
      end
      if (write_request && word == WordStartTimeLo) begin
        start_time[RegDataWidth-1:0] <= regs.wdata;
      end
      if (write_request && word == WordStartTimeHi) begin
        start_time[TimeWidth-1:RegDataWidth] <= regs.wdata[TimeHiWidth-1:0];
      end
    end
  end

  assign regs.error      = 1'b0;
  assign regs.error_code = ERR_NONE;

  // ===========================================================================
  // START capture, cycle C+1
  // ===========================================================================

  logic          command_valid;
  channel_mask_t command_mask;
  channel_mask_t command_busy;
  logic          command_absolute;
  logic          command_clear;
  input_mask_t   command_ro_clear;
  logic          command_ro_conflict;
  time_t         command_lead;
  time_t         command_go_time;
  channel_mask_t request_mask;
  input_mask_t   request_ro_clear;

  assign request_mask     = regs.wdata[StartChanMaskLsb+:NumChannels];
  assign request_ro_clear = regs.wdata[StartRoClearLsb+:NumInputs];

  // A prime still in flight counts as busy because the channel state follows
  // one cycle later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_valid       <= 1'b0;
      command_mask        <= '0;
      command_busy        <= '0;
      command_absolute    <= 1'b0;
      command_clear       <= 1'b0;
      command_ro_clear    <= '0;
      command_ro_conflict <= 1'b0;
    end else begin
      command_valid <= start_request;
      if (start_request) begin
        command_mask        <= request_mask;
        command_busy        <= request_mask & (busy | prime);
        command_absolute    <= regs.wdata[StartAbsoluteBit];
        command_clear       <= regs.wdata[StartClearBit];
        command_ro_clear    <= request_ro_clear;
        command_ro_conflict <= |(request_ro_clear & ro_window);
      end
    end
  end

  // Lead and go time, compared in C+2
  always_ff @(posedge clk) begin
    if (start_request) begin
      command_lead <= start_time - last_time;
      if (regs.wdata[StartAbsoluteBit]) begin
        command_go_time <= start_time - AbsoluteGoOffset;
      end else begin
        command_go_time <= now + ImmediateGoOffset;
      end
    end
  end

  // ===========================================================================
  // START decision, cycle C+2
  // ===========================================================================

  logic      too_near;
  logic      accept;
  logic      refuse;
  err_code_e refuse_code;

  assign too_near = command_absolute && ($signed(command_lead) < $signed(time_t'(LStart)));

  // A START requested in L-1 or L was timed on the old time base.
  always_comb begin
    refuse_code = ERR_NONE;
    if (load_take || align.taken) begin
      refuse_code = ERR_START_ALIGN;
    end else if (|command_busy) begin
      refuse_code = ERR_START_BUSY;
    end else if (too_near) begin
      refuse_code = ERR_START_TIME;
    end else if (command_ro_conflict) begin
      refuse_code = ERR_START_RO_CLEAR;
    end
  end

  assign accept = command_valid && refuse_code == ERR_NONE;
  assign refuse = command_valid && refuse_code != ERR_NONE;

  // ===========================================================================
  // Prime and refusal, cycle C+3
  // ===========================================================================

  logic          refused;
  err_code_e     refused_code;
  channel_mask_t refused_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prime        <= '0;
      refused      <= 1'b0;
      refused_code <= ERR_NONE;
      refused_mask <= '0;
      err.valid    <= 1'b0;
      err.code     <= ERR_NONE;
      err.detail   <= '0;
    end else begin
      prime        <= accept ? command_mask : '0;
      refused      <= refuse;
      refused_code <= refuse_code;
      refused_mask <= command_mask;
      err.valid    <= refused;
      err.code     <= refused_code;
      err.detail   <= ErrDetailWidth'(refused_mask);
    end
  end

  // ===========================================================================
  // Link load and stop
  // ===========================================================================

  channel_mask_t pending;
  logic          idle;

  assign idle      = !(|busy) && !(|prime) && !(|pending) && !(|ro_window);
  assign load_take = align.load && idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      align.taken   <= 1'b0;
      align.refused <= 1'b0;
      link_stop     <= '{default: 1'b0};
    end else begin
      align.taken   <= load_take;
      align.refused <= align.load && !idle;
      link_stop[0]  <= align.stop;
      for (int k = 1; k < StopDelay; k++) begin
        link_stop[k] <= link_stop[k-1];
      end
    end
  end

  // ===========================================================================
  // Go, cycle S0-5
  // ===========================================================================

  channel_mask_t pending_clear;
  input_mask_t   pending_ro_clear[NumChannels];
  channel_mask_t go_match;
  channel_mask_t go_due;
  input_mask_t   ro_clear_due;
  time_t         go_time         [NumChannels];

  // Go also requires PRIMED. A stop before the start cycle then cancels it, and
  // a stale entry never reaches a later run.
  assign go_due = pending & primed & go_match;

  for (genvar c = 0; c < NumChannels; c++) begin : g_go_match
    assign go_match[c] = now == go_time[c];
  end

  // The readout clear rides on the go of the command's channels, so a START
  // that names no channel, or whose channels were all stopped before S0,
  // clears no readout NCO.
  always_comb begin
    ro_clear_due = '0;
    for (int c = 0; c < NumChannels; c++) begin
      if (go_due[c]) begin
        ro_clear_due = ro_clear_due | pending_ro_clear[c];
      end
    end
  end

  input_mask_t ro_clear_q[ClearDelay];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending       <= '0;
      pending_clear <= '0;
      go            <= '0;
      frames_clear  <= '0;
      ro_clear_q    <= '{default: '0};
    end else begin
      go            <= go_due;
      frames_clear  <= go_due & pending_clear;
      ro_clear_q[0] <= ro_clear_due;
      for (int k = 1; k < ClearDelay; k++) begin
        ro_clear_q[k] <= ro_clear_q[k-1];
      end
      for (int c = 0; c < NumChannels; c++) begin
        if (accept && command_mask[c]) begin
          pending[c]       <= 1'b1;
          pending_clear[c] <= command_clear;
        end else if (go_due[c]) begin
          pending[c] <= 1'b0;
        end
      end
    end
  end

  assign ro_clear = ro_clear_q[ClearDelay-1];

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumChannels; c++) begin
      if (accept && command_mask[c]) begin
        go_time[c]          <= command_go_time;
        pending_ro_clear[c] <= command_ro_clear;
      end
    end
  end

endmodule
