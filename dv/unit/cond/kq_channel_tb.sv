// =============================================================================
// kq_channel_tb.sv : program-to-DAC and link halt test of kq_channel
// =============================================================================

module kq_channel_tb;
  import kq_pkg::*;
  import kq_cond_ref_pkg::*;

  localparam int ChannelIndex = 2;
  localparam int ResetCycles = 4;
  localparam int WatchdogCycles = 20000;
  localparam int RunCycleLimit = 1000;

  // Cycles from the prime pulse to go, as the time base sends them
  localparam int PrimeToGo = LStart - LReg - LAnn - 2;

  // Identity runs first, then a matrix and FIR run, a DC run with the IIR and
  // a run whose gain and offset clip the first pulse
  localparam int IdentityRuns = 5;
  localparam int Runs = IdentityRuns + 3;
  localparam int SkewValue[Runs] = '{0, 5, 3, 4, 255, 6, 2, 9};

  // Program: amplitude steps on a flat envelope at zero frequency, so every
  // lane of a cycle carries one known value.
  localparam int Instructions = 5;
  localparam logic signed [AmpWidth-1:0] FirstAmp = 16'sd16384;
  localparam logic signed [AmpWidth-1:0] SecondAmp = 16'sd8192;
  localparam int FirstDuration = 20;
  localparam int SecondDuration = 10;
  localparam int WaitDuration = 5;
  localparam int OffDuration = 7;
  localparam int EndDuration = LSwap;
  localparam int ActiveCycles = FirstDuration + SecondDuration + WaitDuration + OffDuration;

  // Link runs: stop cycle within the program, and the cycle after the start
  // in which the channel first sees the BROKEN bit of its SYNC line
  localparam int StopOffset = FirstDuration + 3;
  localparam int SyncLine = 1;
  localparam int BrokenOffset = 6;

  // rnd(A * 131071, 17) for the cosine of phase 0
  localparam logic [SampleWidth-1:0] FirstLevel = 16'd16384;
  localparam logic [SampleWidth-1:0] SecondLevel = 16'd8192;

  typedef logic [InstrWidth-1:0] word_t;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;
  int   clips_total;

  kq_reg_if regs ();
  kq_mem_if prog_mem ();
  kq_mem_if env_mem ();
  kq_env_share_if env_share ();
  kq_start_if start ();
  kq_trig_if trig ();
  kq_bar_if bar ();
  kq_rdo_if rdo ();
  kq_outcome_if outcome ();
  kq_err_if err ();

  logic [Lanes-1:0][SampleWidth-1:0] dac_i;
  logic [Lanes-1:0][SampleWidth-1:0] dac_q;

  kq_channel u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .channel_index(ChannelIdWidth'(ChannelIndex)),
      .regs         (regs),
      .prog_mem     (prog_mem),
      .env_mem      (env_mem),
      .env_share    (env_share),
      .start        (start),
      .trig         (trig),
      .bar          (bar),
      .rdo          (rdo),
      .outcome      (outcome),
      .err          (err),
      .dac_i_o      (dac_i),
      .dac_q_o      (dac_q)
  );

  // ===========================================================================
  // Units around the channel
  // ===========================================================================

  // Only the flat envelope is used, and no result is ever valid.
  always_comb begin
    env_mem.valid         = 1'b0;
    env_mem.write         = 1'b0;
    env_mem.rmw           = 1'b0;
    env_mem.line          = '0;
    env_mem.wdata         = '0;
    env_share.locked      = 1'b0;
    env_share.count       = '0;

    trig.edge_seen        = '0;
    trig.broken           = broken;
    bar.release_go        = 1'b0;
    bar.timed_out         = 1'b0;
    bar.member_failed     = 1'b0;
    outcome.value         = '0;
    outcome.valid         = '0;
    outcome.invalid       = '0;
    outcome.pending       = '0;
    outcome.default_value = '0;
    outcome.delivered     = '0;
  end

  // Readout, barrier, trigger and envelope requests have no consumer here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_outputs;
  assign unused_outputs = ^{
      rdo.announce,
      rdo.input_sel,
      rdo.result_bit,
      rdo.disc_set,
      rdo.window,
      rdo.cut,
      bar.arrive,
      bar.mask,
      bar.timeout,
      bar.failed,
      trig.waiting,
      prog_mem.rsp_rdata,
      env_mem.rsp_valid,
      env_mem.rsp_error,
      env_mem.rsp_rdata,
      err.code,
      err.detail
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // Only the SYNC_BROKEN halts of the link runs are logged.
  logic      [   NumTriggers-1:0] broken;
  err_code_e                      allowed_code;
  int                             event_at     [$];
  logic      [ErrDetailWidth-1:0] event_detail [$];

  always @(posedge clk) begin
    if (rst_n && err.valid) begin
      if (err.code != allowed_code || allowed_code == ERR_NONE) begin
        $display("FAIL cycle %0d: error event %s", cycle, err.code.name());
        errors <= errors + 1;
      end
      event_at.push_back(cycle);
      event_detail.push_back(err.detail);
    end
  end

  // ===========================================================================
  // Program
  // ===========================================================================

  function automatic word_t pulse(opcode_e op, logic silent, logic [AmpWidth-1:0] amp,
                                  logic [PulseDurWidth-1:0] duration);
    word_t value;
    value                      = '0;
    value[OpcodeMsb:OpcodeLsb] = op;
    value[SilentBit]           = silent;
    value[DurMsb:DurLsb]       = duration;
    value[AmpMsb:AmpLsb]       = amp;
    return value;
  endfunction

  function automatic word_t control(opcode_e op, int duration);
    word_t value;
    value                      = '0;
    value[OpcodeMsb:OpcodeLsb] = op;
    if (op == OP_END) begin
      value[DurMsb:DurLsb] = PulseDurWidth'(duration);
    end else begin
      value[WaitMsb:WaitLsb] = WaitWidth'(duration);
    end
    return value;
  endfunction

  function automatic logic [LineWidth-1:0] program_line();
    word_t words[Instructions];
    logic [LineWidth-1:0] line;
    words[0] = pulse(OP_STA, 1'b0, FirstAmp, PulseDurWidth'(FirstDuration));
    words[1] = pulse(OP_STA, 1'b0, SecondAmp, PulseDurWidth'(SecondDuration));
    words[2] = control(OP_WAIT, WaitDuration);
    words[3] = pulse(OP_STA, 1'b1, SecondAmp, PulseDurWidth'(OffDuration));
    line     = '0;
    for (int slot = 0; slot < InstrPerLine; slot++) begin
      line[slot*InstrWidth+:InstrWidth] = words[slot];
    end
    return line;
  endfunction

  function automatic logic [LineWidth-1:0] sync_line();
    word_t words[InstrPerLine];
    logic [LineWidth-1:0] line;
    words[0] = control(OP_SYNC, 0);
    words[0][SyncTrigMsb:SyncTrigLsb] = TriggerIdWidth'(SyncLine);
    words[1] = pulse(OP_STA, 1'b0, FirstAmp, PulseDurWidth'(FirstDuration));
    words[2] = control(OP_END, EndDuration);
    words[3] = '0;
    line = '0;
    for (int slot = 0; slot < InstrPerLine; slot++) begin
      line[slot*InstrWidth+:InstrWidth] = words[slot];
    end
    return line;
  endfunction

  function automatic logic [LineWidth-1:0] end_line();
    logic [LineWidth-1:0] line;
    line                 = '0;
    line[InstrWidth-1:0] = control(OP_END, EndDuration);
    return line;
  endfunction

  // Value of every lane of cycle t relative to the first start cycle
  function automatic logic [SampleWidth-1:0] level(int offset);
    if (offset < 0) return '0;
    if (offset < FirstDuration) return FirstLevel;
    if (offset < FirstDuration + SecondDuration + WaitDuration) return SecondLevel;
    return '0;
  endfunction

  // ===========================================================================
  // Clock and watchdog
  // ===========================================================================

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL kq_channel_tb: watchdog expired at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // ===========================================================================
  // Bus helpers
  // ===========================================================================

  task automatic idle_buses();
    regs.valid         = 1'b0;
    regs.write         = 1'b0;
    regs.addr          = '0;
    regs.wdata         = '0;
    regs.wstrb         = '1;
    prog_mem.valid     = 1'b0;
    prog_mem.write     = 1'b0;
    prog_mem.rmw       = 1'b0;
    prog_mem.line      = '0;
    prog_mem.wdata     = '0;
    start.prime        = 1'b0;
    start.go           = 1'b0;
    start.frames_clear = 1'b0;
    start.stop         = 1'b0;
  endtask

  task automatic register_access(logic write, logic [7:0] offset, logic [31:0] wdata,
                                 output logic [31:0] rdata);
    @(negedge clk);
    regs.valid = 1'b1;
    regs.write = write;
    regs.addr  = RegChannelBase + RegChannelSpan * 16'(ChannelIndex) + 16'(offset);
    regs.wdata = wdata;
    @(negedge clk);
    regs.valid = 1'b0;
    if (!regs.ack || regs.error) begin
      $display("FAIL cycle %0d: register %h access ack %b error %b", cycle, offset, regs.ack,
               regs.error);
      errors++;
    end
    rdata = regs.rdata;
  endtask

  task automatic write_line(int line, logic [LineWidth-1:0] data);
    @(negedge clk);
    prog_mem.valid = 1'b1;
    prog_mem.write = 1'b1;
    prog_mem.line  = MemLineAddrWidth'(line);
    prog_mem.wdata = data;
    @(negedge clk);
    prog_mem.valid = 1'b0;
    @(negedge clk);
    if (!prog_mem.rsp_valid || prog_mem.rsp_error) begin
      $display("FAIL cycle %0d: program line %0d write refused", cycle, line);
      errors++;
    end
  endtask

  // ===========================================================================
  // Reference
  // ===========================================================================

  // DAC words of the active cycles of a run, counted from the first start.
  // The samples of every other cycle are masked.
  logic [SampleWidth-1:0] expect_i[ActiveCycles][Lanes];
  logic [SampleWidth-1:0] expect_q[ActiveCycles][Lanes];
  int clips_i;
  int clips_q;

  task automatic model_run(coef_t coef);
    longint     x1_i    [ActiveCycles] [Lanes];
    longint     x1_q    [ActiveCycles] [Lanes];
    longint     window_i[     FirTaps];
    longint     window_q[     FirTaps];
    longint     x2_i    [       Lanes];
    longint     x2_q    [       Lanes];
    longint     x3_i    [       Lanes];
    iir_state_t state;

    for (int word = 0; word < ActiveCycles; word++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        qmc(coef, longint'($signed(level(word))), 0, x1_i[word][lane], x1_q[word][lane]);
      end
    end

    clips_i      = 0;
    clips_q      = 0;
    state.value  = '{default: 0};
    state.clamps = 0;
    for (int word = 0; word < ActiveCycles; word++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int k = 0; k < FirTaps; k++) begin
          int sample;
          sample      = Lanes * word + lane - k;
          window_i[k] = (sample < 0) ? 0 : x1_i[sample/Lanes][sample%Lanes];
          window_q[k] = (sample < 0) ? 0 : x1_q[sample/Lanes][sample%Lanes];
        end
        x2_i[lane] = clamp(fir(coef.fir_i, window_i), X2Width);
        x2_q[lane] = clamp(fir(coef.fir_q, window_q), X2Width);
      end
      if (coef.dc_mode) begin
        state = iir(coef, x2_i, state, x3_i);
      end else begin
        x3_i = x2_i;
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        expect_i[word][lane] = SampleWidth'(clamp(x3_i[lane], SampleWidth));
        expect_q[word][lane] = SampleWidth'(clamp(x2_q[lane], SampleWidth));
        clips_i += int'(!fits(x3_i[lane], SampleWidth));
        clips_q += int'(!fits(x2_q[lane], SampleWidth));
      end
    end
  endtask

  // ===========================================================================
  // DAC check
  // ===========================================================================

  // Sample k of cycle t leaves at output sample 4 (t + L_OUT) + k + skew.
  int first_start;
  int skew;
  int active_samples;
  int cut_word;

  // Words from cut_word on are expected zero, after a stop or in a SYNC.
  initial begin
    first_start    = -RunCycleLimit;
    skew           = 0;
    active_samples = 0;
    cut_word       = ActiveCycles;
    forever begin
      @(negedge clk);
      if (rst_n) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          int sample;
          int word;
          logic [SampleWidth-1:0] want_i;
          logic [SampleWidth-1:0] want_q;
          sample = Lanes * (cycle - LOut) + lane - skew;
          word   = (sample >= 0) ? sample / Lanes - first_start : -1;
          want_i = '0;
          want_q = '0;
          if (word >= 0 && word < ActiveCycles && word < cut_word) begin
            want_i = expect_i[word][sample%Lanes];
            want_q = expect_q[word][sample%Lanes];
            active_samples++;
          end
          if (dac_i[lane] !== want_i || dac_q[lane] !== want_q) begin
            $display("FAIL cycle %0d lane %0d skew %0d: DAC %h %h, expected %h %h", cycle, lane,
                     skew, dac_i[lane], dac_q[lane], want_i, want_q);
            errors++;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Coefficient sets
  // ===========================================================================

  function automatic coef_t random_fir(coef_t coef);
    for (int k = 0; k < FirTaps; k++) begin
      coef.fir_i[k] = signed_field(longint'($urandom), 11);
      coef.fir_q[k] = signed_field(longint'($urandom), 11);
    end
    coef.fir_i[0] += Unity;
    coef.fir_q[0] += Unity;
    return coef;
  endfunction

  function automatic coef_t run_coef(int index);
    coef_t coef;
    real a[IirSections];
    real g[IirSections];
    coef = identity(1'b0);
    case (index - IdentityRuns)
      0: begin
        coef = random_fir(coef);
        coef.matrix = '{
            Unity + signed_field(longint'($urandom), 12),
            signed_field(longint'($urandom), 12),
            longint'($urandom_range(8192)),
            Unity
        };
        coef.offset = '{signed_field(longint'($urandom), 10), signed_field(longint'($urandom), 10)};
      end
      1: begin
        coef = random_fir(identity(1'b1));
        coef.offset = '{signed_field(longint'($urandom), 10), signed_field(longint'($urandom), 10)};
        a = '{0.999, 0.99};
        g = '{0.01 * real'($urandom_range(100)) / 100.0, -0.05};
        coef = poles(coef, a, g);
      end
      2: begin
        coef.matrix = '{32767, 0, 0, 32767};
        coef.offset = '{longint'($urandom_range(2000, 500)), 0};
      end
      default: ;
    endcase
    return coef;
  endfunction

  task automatic write_register(logic [7:0] offset, logic [31:0] value);
    logic [31:0] rdata;
    register_access(1'b1, offset, value, rdata);
    if (rdata != '0) begin
      $display("FAIL cycle %0d: write to %h returned read data %h", cycle, offset, rdata);
      errors++;
    end
  endtask

  task automatic write_coef(coef_t coef);
    write_register(RegChCtrl, {31'd0, coef.dc_mode});
    write_register(8'h90, {16'(coef.matrix[1]), 16'(coef.matrix[0])});
    write_register(8'h94, {16'(coef.matrix[3]), 16'(coef.matrix[2])});
    write_register(8'h98, {16'(coef.offset[1]), 16'(coef.offset[0])});
    for (int j = 0; j < FirTaps / 2; j++) begin
      write_register(8'ha0 + 8'(4 * j), {16'(coef.fir_i[2*j+1]), 16'(coef.fir_i[2*j])});
      write_register(8'hc0 + 8'(4 * j), {16'(coef.fir_q[2*j+1]), 16'(coef.fir_q[2*j])});
    end
    for (int k = 0; k < IirSections; k++) begin
      for (int p = 0; p < Lanes; p++) begin
        write_register(8'h50 + 8'(32 * k + 4 * p), 32'(22'(coef.iir_d[k][p])));
        write_register(8'h60 + 8'(32 * k + 4 * p), 32'(30'(coef.iir_b[k][p])));
      end
    end
  endtask

  // ===========================================================================
  // Runs
  // ===========================================================================

  task automatic run(int skew_value, coef_t coef);
    logic [31:0] rdata;
    int prime_cycle;
    int end_start;

    write_coef(coef);
    model_run(coef);
    register_access(1'b1, RegChSkew, 32'(skew_value), rdata);
    skew = skew_value;

    @(negedge clk);
    start.prime = 1'b1;
    prime_cycle = cycle;
    @(negedge clk);
    start.prime = 1'b0;
    repeat (PrimeToGo - 1) @(negedge clk);
    start.go           = 1'b1;
    start.frames_clear = 1'b1;
    first_start        = cycle + LAnn + 2;
    @(negedge clk);
    start.go           = 1'b0;
    start.frames_clear = 1'b0;

    end_start          = first_start + FirstDuration + SecondDuration + WaitDuration + OffDuration;
    while (start.state != CH_DONE && cycle < prime_cycle + RunCycleLimit) begin
      @(negedge clk);
      if (start.state == CH_RUNNING && cycle > end_start) begin
        $display("FAIL cycle %0d: still running after the END start %0d", cycle, end_start);
        errors++;
      end
    end
    if (cycle != end_start + LDrain) begin
      $display("FAIL skew %0d: DONE in cycle %0d, expected %0d", skew_value, cycle,
               end_start + LDrain);
      errors++;
    end

    register_access(1'b0, RegChStatus, '0, rdata);
    if (rdata[2:0] != CH_DONE || rdata[15:8] != ERR_NONE) begin
      $display("FAIL skew %0d: STATUS %h after the run", skew_value, rdata);
      errors++;
    end
    register_access(1'b0, RegChClipI, '0, rdata);
    if (rdata != 32'(clips_i)) begin
      $display("FAIL skew %0d: CLIP_I %0d, expected %0d", skew_value, rdata, clips_i);
      errors++;
    end
    register_access(1'b0, RegChClipQ, '0, rdata);
    if (rdata != 32'(clips_q)) begin
      $display("FAIL skew %0d: CLIP_Q %0d, expected %0d", skew_value, rdata, clips_q);
      errors++;
    end
    clips_total += clips_i + clips_q;
    register_access(1'b1, RegChClipI, '0, rdata);
    register_access(1'b1, RegChClipQ, '0, rdata);
    repeat (LOut) @(negedge clk);
  endtask

  // ===========================================================================
  // Link runs
  // ===========================================================================

  task automatic start_channel();
    @(negedge clk);
    start.prime = 1'b1;
    @(negedge clk);
    start.prime = 1'b0;
    repeat (PrimeToGo - 1) @(negedge clk);
    start.go    = 1'b1;
    first_start = cycle + LAnn + 2;
    @(negedge clk);
    start.go = 1'b0;
  endtask

  task automatic expect_final(string what, int zero, ch_state_e state, err_code_e code);
    logic [31:0] rdata;
    while (cycle < zero + LDrain) begin
      @(negedge clk);
      if (start.state != CH_DRAINING && cycle > zero && cycle < zero + LDrain) begin
        $display("FAIL %s: state %s in cycle %0d, draining from %0d", what, start.state.name(),
                 cycle, zero);
        errors++;
      end
    end
    @(negedge clk);
    if (start.state != state) begin
      $display("FAIL %s: state %s in cycle %0d, expected %s", what, start.state.name(), cycle,
               state.name());
      errors++;
    end
    register_access(1'b0, RegChStatus, '0, rdata);
    if (rdata[2:0] != state || rdata[15:8] != code) begin
      $display("FAIL %s: STATUS %h", what, rdata);
      errors++;
    end
  endtask

  // The link stop in X + L_LINK_STOP reaches the channel one cycle earlier.
  task automatic link_stop_run();
    write_coef(identity(1'b0));
    model_run(identity(1'b0));
    write_register(RegChSkew, '0);
    skew     = 0;
    cut_word = StopOffset;
    start_channel();
    while (cycle < first_start + StopOffset - 1) @(negedge clk);
    start.stop = 1'b1;
    @(negedge clk);
    start.stop = 1'b0;
    expect_final("link stop", first_start + StopOffset, CH_STOPPED, ERR_NONE);
    repeat (LOut) @(negedge clk);
  endtask

  // A SYNC halts once it sees the mark, and a later SYNC on the marked line
  // halts in its start cycle.
  task automatic sync_broken_runs();
    int first_halt;
    write_line(0, sync_line());
    cut_word     = 0;
    allowed_code = ERR_SYNC_BROKEN;

    start_channel();
    while (cycle < first_start + BrokenOffset) @(negedge clk);
    broken[SyncLine] = 1'b1;
    first_halt       = first_start + BrokenOffset + 1;
    expect_final("SYNC on a new mark", first_halt, CH_HALTED, ERR_SYNC_BROKEN);

    start_channel();
    expect_final("SYNC on a marked line", first_start, CH_HALTED, ERR_SYNC_BROKEN);
    broken[SyncLine] = 1'b0;

    // Both events come at the same distance from their halts.
    if (event_at.size() != 2 || event_at[1] - event_at[0] != first_start - first_halt ||
        event_detail[0] != '0 || event_detail[1] != '0) begin
      $display("FAIL SYNC_BROKEN events: %p", event_at);
      errors++;
    end
  endtask

  initial begin
    cycle        = 0;
    errors       = 0;
    clips_total  = 0;
    broken       = '0;
    allowed_code = ERR_NONE;
    idle_buses();

    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;

    write_line(0, program_line());
    write_line(1, end_line());

    for (int index = 0; index < Runs; index++) begin
      run(SkewValue[index], run_coef(index));
    end
    link_stop_run();
    sync_broken_runs();

    if (active_samples != (Runs * ActiveCycles + StopOffset) * Lanes || clips_total == 0) begin
      $display("FAIL kq_channel_tb: %0d active samples checked, %0d clipped", active_samples,
               clips_total);
      errors++;
    end

    if (errors == 0) begin
      $display("PASS kq_channel_tb (%0d cycles, %0d runs, %0d samples clipped)", cycle, Runs,
               clips_total);
      $finish;
    end else begin
      $display("FAIL kq_channel_tb: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
