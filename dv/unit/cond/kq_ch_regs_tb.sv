// =============================================================================
// kq_ch_regs_tb.sv : random register access test of kq_ch_regs
// =============================================================================

module kq_ch_regs_tb;
  import kq_pkg::*;

  localparam int ClipCountWidth = $clog2(Lanes + 1);
  localparam int ResetCycles = 4;
  localparam int Cycles = 200000;
  localparam int WatchdogCycles = Cycles + 100;

  // The second instance has narrow clip counters so that they saturate.
  localparam int Duts = 2;
  localparam int DutClipWidth[Duts] = '{RegDataWidth, 6};

  localparam int RequestPercent = 60;
  localparam int WritePercent = 60;
  localparam int UnknownPercent = 5;
  localparam int ZeroTimeoutPercent = 20;
  localparam int BusyTogglePerMille = 20;
  localparam int ArmTogglePerMille = 30;
  localparam int SwapPerMille = 10;
  localparam int FlagPercent = 5;
  localparam int ClipPercent = 30;
  localparam int ResetPerMille = 1;
  localparam int QuietPerMille = 5;
  localparam int QuietCycles = 200;
  localparam int MinLocked = 2000;
  localparam int MinValueErrors = 300;
  localparam int MinSaturated = 1000;
  localparam int MinRuleWrites = 5000;
  localparam int MinCoefWrites = 20000;
  localparam int CoefPercent = 50;

  // feedback rule of frame f at RegChRule + 4 f
  localparam logic [31:0] RuleMask = 32'hffff_007f;
  localparam int RuleStepWidth = 16;

  localparam int NumOffsets = 14;
  localparam logic [7:0] Offsets[NumOffsets] = '{
      RegChCtrl,
      RegChCmd,
      RegChStatus,
      RegChSkew,
      RegChSlew,
      RegChTimeout,
      RegChViolation,
      RegChClipI,
      RegChClipQ,
      RegChPc,
      RegChRule,
      RegChRule + 8'h04,
      RegChRule + 8'h08,
      RegChRule + 8'h0c
  };

  // Coefficient words: IIR from 0x50, QMC_I, QMC_Q and OFFSET from 0x90, then
  // FIR_I from 0xa0 and FIR_Q from 0xc0
  localparam logic [7:0] RegChIir = 8'h50;
  localparam int IirWords = 16;
  localparam int FirWords = 8;
  localparam logic [31:0] DecayMask = 32'h003f_ffff;
  localparam logic [31:0] GainMask = 32'h3fff_ffff;
  localparam logic [31:0] Unity = 32'h0000_4000;

  localparam int CoefWidth = 16;
  localparam int FirTaps = 16;
  localparam int IirDecayWidth = 22;
  localparam int IirGainWidth = 30;
  localparam int IirSections = 2;

  logic                                                                  clk;
  logic                                                                  rst_n;
  int                                                                    cycle;
  int                                                                    errors;

  // ===========================================================================
  // Devices under test
  // ===========================================================================

  // shared inputs
  logic                                                                  valid;
  logic                                                                  write;
  logic      [  RegAddrWidth-1:0]                                        addr;
  logic      [  RegDataWidth-1:0]                                        wdata;
  logic                                                                  active_bank;
  logic                                                                  armed;
  logic                                                                  swap_ready;
  ch_state_e                                                             state;
  err_code_e                                                             halt_code;
  logic      [ ProgAddrWidth-1:0]                                        halt_addr;
  logic      [ ProgAddrWidth-1:0]                                        pc;
  logic                                                                  busy;
  logic                                                                  late_flag_set;
  logic                                                                  invalid_flag_set;
  logic      [ClipCountWidth-1:0]                                        clip_i_count;
  logic      [ClipCountWidth-1:0]                                        clip_q_count;

  // outputs per instance
  logic                                                                  ack              [Duts];
  logic                                                                  error            [Duts];
  err_code_e                                                             error_code       [Duts];
  logic      [  RegDataWidth-1:0]                                        rdata            [Duts];
  logic                                                                  bank_write       [Duts];
  logic                                                                  bank_value       [Duts];
  logic                                                                  arm              [Duts];
  logic                                                                  disarm           [Duts];
  logic                                                                  stop             [Duts];
  logic      [  TimeoutWidth-1:0]                                        default_timeout  [Duts];
  logic                                                                  dc_mode          [Duts];
  logic      [     SlewWidth-1:0]                                        slew             [Duts];
  logic      [     SkewWidth-1:0]                                        skew             [Duts];
  logic      [     NumFrames-1:0]                                        rule_enable      [Duts];
  logic      [     NumFrames-1:0]                                        rule_polarity    [Duts];
  logic      [     NumFrames-1:0][ResultBitWidth-1:0]                    rule_bit         [Duts];
  logic      [     NumFrames-1:0][ RuleStepWidth-1:0]                    rule_step        [Duts];

  logic      [               3:0][     CoefWidth-1:0]                    qmc_matrix       [Duts];
  logic      [               1:0][   SampleWidth-1:0]                    qmc_offset       [Duts];
  logic      [       FirTaps-1:0][     CoefWidth-1:0]                    fir_taps_i       [Duts];
  logic      [       FirTaps-1:0][     CoefWidth-1:0]                    fir_taps_q       [Duts];
  logic      [   IirSections-1:0][         Lanes-1:0][IirDecayWidth-1:0] iir_d            [Duts];
  logic      [   IirSections-1:0][         Lanes-1:0][ IirGainWidth-1:0] iir_b            [Duts];

  for (genvar dut = 0; dut < Duts; dut++) begin : g_dut
    kq_reg_if regs ();

    assign regs.valid      = valid;
    assign regs.write      = write;
    assign regs.addr       = addr;
    assign regs.wdata      = wdata;
    assign regs.wstrb      = '1;
    assign ack[dut]        = regs.ack;
    assign error[dut]      = regs.error;
    assign error_code[dut] = regs.error_code;
    assign rdata[dut]      = regs.rdata;

    kq_ch_regs #(
        .ClipWidth(DutClipWidth[dut])
    ) u_dut (
        .clk             (clk),
        .rst_n           (rst_n),
        .regs            (regs),
        .bank_write      (bank_write[dut]),
        .bank_value      (bank_value[dut]),
        .arm             (arm[dut]),
        .disarm          (disarm[dut]),
        .active_bank     (active_bank),
        .armed           (armed),
        .swap_ready      (swap_ready),
        .stop            (stop[dut]),
        .default_timeout (default_timeout[dut]),
        .state           (state),
        .halt_code       (halt_code),
        .halt_addr       (halt_addr),
        .pc              (pc),
        .busy            (busy),
        .late_flag_set   (late_flag_set),
        .invalid_flag_set(invalid_flag_set),
        .dc_mode         (dc_mode[dut]),
        .slew            (slew[dut]),
        .skew            (skew[dut]),
        .clip_i_count    (clip_i_count),
        .clip_q_count    (clip_q_count),
        .rule_enable     (rule_enable[dut]),
        .rule_polarity   (rule_polarity[dut]),
        .rule_bit        (rule_bit[dut]),
        .rule_step       (rule_step[dut]),
        .qmc_matrix      (qmc_matrix[dut]),
        .qmc_offset      (qmc_offset[dut]),
        .fir_taps_i      (fir_taps_i[dut]),
        .fir_taps_q      (fir_taps_q[dut]),
        .iir_d           (iir_d[dut]),
        .iir_b           (iir_b[dut])
    );
  end

  // ===========================================================================
  // Reference
  // ===========================================================================

  typedef struct {
    logic                    dc_mode;
    logic [SkewWidth-1:0]    skew;
    logic [SlewWidth-1:0]    slew;
    logic [TimeoutWidth-1:0] timeout;
    logic                    late;
    logic                    invalid;
    logic [31:0]             clip_i[Duts];
    logic [31:0]             clip_q[Duts];
    logic [31:0]             rule[NumFrames];
    logic [31:0]             coef[64];
  } model_t;

  typedef struct {
    logic        ack;
    logic        error;
    err_code_e   code;
    logic [31:0] rdata[Duts];
    logic        stop;
    logic        arm;
    logic        disarm;
    logic        bank_write;
  } response_t;

  model_t          model;
  response_t       expected;
  int              bank_due;
  logic            bank_next;
  int              quiet_until;
  int              locked_count;
  int              value_count;
  int              saturated_count;
  int              rule_count;
  int              coef_count;
  logic      [7:0] coef_offsets    [$];

  function automatic model_t reset_model();
    model_t value;
    value.dc_mode = 1'b0;
    value.skew    = '0;
    value.slew    = '0;
    value.timeout = DefaultTimeout;
    value.late    = 1'b0;
    value.invalid = 1'b0;
    for (int dut = 0; dut < Duts; dut++) begin
      value.clip_i[dut] = '0;
      value.clip_q[dut] = '0;
    end
    value.rule = '{default: '0};
    value.coef = '{default: '0};
    value.coef[RegChQmcI[7:2]] = Unity;
    value.coef[RegChQmcQ[7:2]] = Unity << 16;
    value.coef[RegChFirI[7:2]] = Unity;
    value.coef[RegChFirQ[7:2]] = Unity;
    return value;
  endfunction

  function automatic logic [31:0] add_clips(logic [31:0] count, int increment, int width);
    longint total;
    longint limit;
    total = longint'(count) + longint'(increment);
    limit = (longint'(1) << width) - 1;
    return (total > limit) ? 32'(limit) : total[31:0];
  endfunction

  function automatic logic [31:0] read_register(logic [7:0] offset, logic [31:0] clip_i,
                                                logic [31:0] clip_q);
    logic [31:0] value;
    value = '0;
    case (offset)
      RegChCtrl: value = {30'd0, active_bank, model.dc_mode};
      RegChStatus:
      value = {6'd0, halt_addr, halt_code, 2'd0, swap_ready, armed, active_bank, state};
      RegChSkew: value = {24'd0, model.skew};
      RegChSlew: value = {16'd0, model.slew};
      RegChTimeout: value = model.timeout;
      RegChViolation: value = {30'd0, model.invalid, model.late};
      RegChClipI: value = clip_i;
      RegChClipQ: value = clip_q;
      RegChPc: value = {22'd0, pc};
      default:
      value = is_rule(offset) ? model.rule[offset[3:2]] :
          is_coef(offset) ? model.coef[offset[7:2]] : '0;
    endcase
    return value;
  endfunction

  function automatic bit is_rule(logic [7:0] offset);
    return offset >= RegChRule && offset < RegChRule + 8'(4 * NumFrames);
  endfunction

  function automatic bit is_coef(logic [7:0] offset);
    foreach (coef_offsets[index]) begin
      if (offset == coef_offsets[index]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Expected response and state after the request of the current cycle
  task automatic step_model();
    logic [7:0] offset;
    bit known;
    bit locked;
    bit bad_value;
    bit accepted;
    model_t next;

    offset = {addr[7:2], 2'b00};
    known  = 1'b0;
    for (int index = 0; index < NumOffsets; index++) begin
      known |= (offset == Offsets[index]);
    end
    known = (known || is_coef(offset)) && valid;
    locked = write && ((offset == RegChCtrl && (busy || (armed && wdata[1] != active_bank))) ||
                       ((offset == RegChSkew || offset == RegChSlew) && busy));
    bad_value = write && offset == RegChTimeout && wdata == '0;
    accepted = known && write && !locked && !bad_value;

    expected.ack = known;
    expected.error = known && (locked || bad_value);
    expected.code = !expected.error ? ERR_NONE : locked ? ERR_REG_LOCKED : ERR_REG_VALUE;
    expected.stop = accepted && offset == RegChCmd && wdata[0];
    expected.arm = accepted && offset == RegChCmd && wdata[1];
    expected.disarm = accepted && offset == RegChCmd && wdata[2];
    expected.bank_write = accepted && offset == RegChCtrl && wdata[1] != active_bank;
    for (int dut = 0; dut < Duts; dut++) begin
      expected.rdata[dut] = (known && !write) ?
          read_register(offset, model.clip_i[dut], model.clip_q[dut]) : '0;
    end
    if (expected.bank_write) begin
      bank_due  = cycle + 2;
      bank_next = wdata[1];
    end
    if (known && locked) locked_count++;
    if (known && bad_value) value_count++;

    next = model;
    if (accepted) begin
      case (offset)
        RegChCtrl: next.dc_mode = wdata[0];
        RegChSkew: next.skew = wdata[7:0];
        RegChSlew: next.slew = wdata[15:0];
        RegChTimeout: next.timeout = wdata;
        RegChViolation: begin
          next.late    = model.late && !wdata[0];
          next.invalid = model.invalid && !wdata[1];
        end
        RegChClipI: next.clip_i = '{default: '0};
        RegChClipQ: next.clip_q = '{default: '0};
        default: begin
          if (is_rule(offset)) begin
            next.rule[offset[3:2]] = wdata & RuleMask;
            rule_count++;
          end
          if (is_coef(offset)) begin
            // IIR decays sit at 0x50 and 0x70, the gains at 0x60 and 0x80
            if (offset >= RegChQmcI) next.coef[offset[7:2]] = wdata;
            else next.coef[offset[7:2]] = wdata & (offset[4] ? DecayMask : GainMask);
            coef_count++;
          end
        end
      endcase
    end
    next.late    = next.late || late_flag_set;
    next.invalid = next.invalid || invalid_flag_set;
    for (int dut = 0; dut < Duts; dut++) begin
      next.clip_i[dut] = add_clips(next.clip_i[dut], int'(clip_i_count), DutClipWidth[dut]);
      next.clip_q[dut] = add_clips(next.clip_q[dut], int'(clip_q_count), DutClipWidth[dut]);
      if (next.clip_i[dut] == 32'((longint'(1) << DutClipWidth[dut]) - 1)) begin
        saturated_count++;
      end
    end
    model = next;
  endtask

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
      $display("FAIL kq_ch_regs_tb: watchdog expired at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // ===========================================================================
  // Check, then drive the next cycle
  // ===========================================================================

  task automatic check();
    for (int dut = 0; dut < Duts; dut++) begin
      if (ack[dut] !== expected.ack || error[dut] !== expected.error ||
          error_code[dut] !== expected.code || rdata[dut] !== expected.rdata[dut]) begin
        $display("FAIL cycle %0d dut %0d: response %b %b %s %h, expected %b %b %s %h", cycle, dut,
                 ack[dut], error[dut], error_code[dut].name(), rdata[dut], expected.ack,
                 expected.error, expected.code.name(), expected.rdata[dut]);
        errors++;
      end
      if (stop[dut] !== expected.stop || arm[dut] !== expected.arm ||
          disarm[dut] !== expected.disarm || bank_write[dut] !== expected.bank_write ||
          (bank_write[dut] && bank_value[dut] !== bank_next)) begin
        $display("FAIL cycle %0d dut %0d: pulses %b%b%b%b, expected %b%b%b%b", cycle, dut,
                 stop[dut], arm[dut], disarm[dut], bank_write[dut], expected.stop, expected.arm,
                 expected.disarm, expected.bank_write);
        errors++;
      end
      if (dc_mode[dut] !== model.dc_mode || skew[dut] !== model.skew ||
          slew[dut] !== model.slew || default_timeout[dut] !== model.timeout) begin
        $display("FAIL cycle %0d dut %0d: settings %b %h %h %h, expected %b %h %h %h", cycle, dut,
                 dc_mode[dut], skew[dut], slew[dut], default_timeout[dut], model.dc_mode,
                 model.skew, model.slew, model.timeout);
        errors++;
      end
      check_coefficients(dut);
      for (int f = 0; f < NumFrames; f++) begin
        if ({rule_step[dut][f], 9'd0, rule_bit[dut][f], rule_polarity[dut][f],
             rule_enable[dut][f]} !== model.rule[f]) begin
          $display("FAIL cycle %0d dut %0d: frame %0d rule %b %b %0d %h, expected %h", cycle, dut,
                   f, rule_enable[dut][f], rule_polarity[dut][f], rule_bit[dut][f],
                   rule_step[dut][f], model.rule[f]);
          errors++;
        end
      end
    end
  endtask

  // Register words as the block presents them on its coefficient ports
  task automatic check_coefficients(int dut);
    logic [ 5:0] word;
    logic [31:0] pair;
    if ({qmc_matrix[dut], qmc_offset[dut]} !==
        {model.coef[RegChQmcQ[7:2]], model.coef[RegChQmcI[7:2]], model.coef[RegChOffset[7:2]]}) begin
      $display("FAIL cycle %0d dut %0d: matrix %h offsets %h", cycle, dut, qmc_matrix[dut],
               qmc_offset[dut]);
      errors++;
    end
    for (int j = 0; j < FirWords; j++) begin
      pair = {fir_taps_i[dut][2*j+1], fir_taps_i[dut][2*j]};
      if (pair !== model.coef[RegChFirI[7:2]+6'(j)]) begin
        $display("FAIL cycle %0d dut %0d: FIR_I_%0d %h, expected %h", cycle, dut, j, pair,
                 model.coef[RegChFirI[7:2]+6'(j)]);
        errors++;
      end
      pair = {fir_taps_q[dut][2*j+1], fir_taps_q[dut][2*j]};
      if (pair !== model.coef[RegChFirQ[7:2]+6'(j)]) begin
        $display("FAIL cycle %0d dut %0d: FIR_Q_%0d %h, expected %h", cycle, dut, j, pair,
                 model.coef[RegChFirQ[7:2]+6'(j)]);
        errors++;
      end
    end
    for (int k = 0; k < IirSections; k++) begin
      for (int p = 0; p < Lanes; p++) begin
        word = RegChIir[7:2] + 6'(8 * k + p);
        if (32'(iir_d[dut][k][p]) !== model.coef[word] ||
            32'(iir_b[dut][k][p]) !== model.coef[word+4]) begin
          $display("FAIL cycle %0d dut %0d: IIR section %0d term %0d %h %h, expected %h %h", cycle,
                   dut, k + 1, p, iir_d[dut][k][p], iir_b[dut][k][p], model.coef[word],
                   model.coef[word+4]);
          errors++;
        end
      end
    end
  endtask

  // Quiet stretches without clip clears let the narrow counters saturate.
  task automatic drive_request();
    logic [7:0] offset;
    valid = ($urandom_range(99) < RequestPercent);
    write = ($urandom_range(99) < WritePercent);
    if ($urandom_range(999) < QuietPerMille) begin
      quiet_until = cycle + QuietCycles;
    end
    if ($urandom_range(99) < UnknownPercent) begin
      offset = 8'(4 * $urandom_range(10, 63));
    end else if ($urandom_range(99) < CoefPercent) begin
      offset = coef_offsets[$urandom_range(coef_offsets.size()-1)];
    end else begin
      offset = Offsets[$urandom_range(NumOffsets-1)];
    end
    if (write && cycle < quiet_until && (offset == RegChClipI || offset == RegChClipQ)) begin
      write = 1'b0;
    end
    addr  = {RegChannelBase[15:12], 4'($urandom_range(7)), offset | 8'($urandom_range(3))};
    wdata = $urandom;
    if (offset == RegChTimeout && $urandom_range(99) < ZeroTimeoutPercent) begin
      wdata = '0;
    end
    if (offset == RegChCtrl || offset == RegChCmd) begin
      wdata = wdata & 32'h7;
    end
  endtask

  task automatic drive_units();
    // Fetch takes a bank write one cycle after the pulse and swaps only while busy.
    if (cycle == bank_due) begin
      active_bank = bank_next;
    end else if (busy && $urandom_range(999) < SwapPerMille) begin
      active_bank = !active_bank;
    end
    if ($urandom_range(999) < BusyTogglePerMille) busy = !busy;
    if ($urandom_range(999) < ArmTogglePerMille) armed = !armed;
    swap_ready       = armed && ($urandom_range(1) == 1);
    state            = ch_state_e'($urandom_range(6));
    halt_code        = err_code_e'($urandom_range(255));
    halt_addr        = ProgAddrWidth'($urandom);
    pc               = ProgAddrWidth'($urandom);
    late_flag_set    = ($urandom_range(99) < FlagPercent);
    invalid_flag_set = ($urandom_range(99) < FlagPercent);
    clip_i_count     = ($urandom_range(99) < ClipPercent) ? 3'($urandom_range(4)) : '0;
    clip_q_count     = ($urandom_range(99) < ClipPercent) ? 3'($urandom_range(4)) : '0;
  endtask

  initial begin
    cycle           = 0;
    errors          = 0;
    locked_count    = 0;
    value_count     = 0;
    saturated_count = 0;
    rule_count      = 0;
    coef_count      = 0;
    for (int word = 0; word < IirWords; word++) coef_offsets.push_back(RegChIir + 8'(4 * word));
    coef_offsets.push_back(RegChQmcI);
    coef_offsets.push_back(RegChQmcQ);
    coef_offsets.push_back(RegChOffset);
    for (int word = 0; word < FirWords; word++) begin
      coef_offsets.push_back(RegChFirI + 8'(4 * word));
      coef_offsets.push_back(RegChFirQ + 8'(4 * word));
    end
    bank_due    = -1;
    bank_next   = 1'b0;
    quiet_until = 0;
    busy        = 1'b0;
    armed       = 1'b0;
    active_bank = 1'b0;
    valid       = 1'b0;

    while (cycle < Cycles) begin
      @(negedge clk);
      if (!rst_n) begin
        model    = reset_model();
        expected = '{code: ERR_NONE, rdata: '{default: '0}, default: 1'b0};
        bank_due = -1;
      end else begin
        check();
      end

      rst_n = !(cycle < ResetCycles || $urandom_range(999) < ResetPerMille);
      drive_units();
      drive_request();
      if (rst_n) begin
        step_model();
      end
    end

    if (locked_count < MinLocked || value_count < MinValueErrors ||
        saturated_count < MinSaturated || rule_count < MinRuleWrites ||
        coef_count < MinCoefWrites) begin
      $display(
          "FAIL kq_ch_regs_tb: coverage %0d locked, %0d zero timeouts, %0d saturated, %0d rules, %0d coefficients",
          locked_count, value_count, saturated_count, rule_count, coef_count);
      errors++;
    end

    if (errors == 0) begin
      $display(
          "PASS kq_ch_regs_tb (%0d cycles, %0d locked, %0d zero timeouts, %0d saturated, %0d coefficient writes)",
          cycle, locked_count, value_count, saturated_count, coef_count);
      $finish;
    end else begin
      $display("FAIL kq_ch_regs_tb: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
