// =============================================================================
// kq_ch_regs.sv : channel register window
// =============================================================================

module kq_ch_regs
  import kq_pkg::*;
#(
    parameter int ClipWidth = RegDataWidth,

    localparam int ClipCountWidth = $clog2(Lanes + 1),
    localparam int RuleStepLsb = 16,
    localparam int RuleStepWidth = RegDataWidth - RuleStepLsb,
    localparam int CoefWidth = 16,
    localparam int FirTaps = 16,
    localparam int IirDecayWidth = ChIirDecayWidth,
    localparam int IirGainWidth = ChIirGainWidth,
    localparam int IirSections = 2
) (
    input logic clk,
    input logic rst_n,

    kq_reg_if.slave regs,

    // program fetch
    output logic bank_write,
    output logic bank_value,
    output logic arm,
    output logic disarm,
    input  logic active_bank,
    input  logic armed,
    input  logic swap_ready,

    // issue engine
    output logic                          stop,
    output logic      [ TimeoutWidth-1:0] default_timeout,
    input  ch_state_e                     state,
    input  err_code_e                     halt_code,
    input  logic      [ProgAddrWidth-1:0] halt_addr,
    input  logic      [ProgAddrWidth-1:0] pc,
    input  logic                          busy,
    input  logic                          late_flag_set,
    input  logic                          invalid_flag_set,

    // datapath settings and clip counts
    output logic                      dc_mode,
    output logic [     SlewWidth-1:0] slew,
    output logic [     SkewWidth-1:0] skew,
    input  logic [ClipCountWidth-1:0] clip_i_count,
    input  logic [ClipCountWidth-1:0] clip_q_count,

    // feedback rules of the NCO frames
    output logic [NumFrames-1:0]                     rule_enable,
    output logic [NumFrames-1:0]                     rule_polarity,
    output logic [NumFrames-1:0][ResultBitWidth-1:0] rule_bit,
    output logic [NumFrames-1:0][ RuleStepWidth-1:0] rule_step,

    // conditioning coefficients
    output logic [            3:0][  CoefWidth-1:0]                    qmc_matrix,
    output logic [            1:0][SampleWidth-1:0]                    qmc_offset,
    output logic [    FirTaps-1:0][  CoefWidth-1:0]                    fir_taps_i,
    output logic [    FirTaps-1:0][  CoefWidth-1:0]                    fir_taps_q,
    output logic [IirSections-1:0][      Lanes-1:0][IirDecayWidth-1:0] iir_d,
    output logic [IirSections-1:0][      Lanes-1:0][ IirGainWidth-1:0] iir_b
);

  // ===========================================================================
  // Field positions
  // ===========================================================================

  localparam int CtrlModeBit = 0;
  localparam int CtrlBankBit = 1;

  localparam int CmdStopBit = 0;
  localparam int CmdArmBit = 1;
  localparam int CmdDisarmBit = 2;

  localparam int StatusStateLsb = 0;
  localparam int StatusBankBit = 3;
  localparam int StatusArmedBit = 4;
  localparam int StatusReadyBit = 5;
  localparam int StatusCodeLsb = 8;
  localparam int StatusAddrLsb = 16;

  localparam int ViolationLateBit = 0;
  localparam int ViolationInvalidBit = 1;

  localparam int RuleEnableBit = 0;
  localparam int RulePolarityBit = 1;
  localparam int RuleBitLsb = 2;

  localparam int OffsetLsb = 2;
  localparam int OffsetMsb = 7;

  localparam logic [ClipWidth-1:0] ClipMax = '1;

  typedef logic [OffsetMsb-OffsetLsb:0] offset_t;

  localparam offset_t OffsetCtrl = RegChCtrl[OffsetMsb:OffsetLsb];
  localparam offset_t OffsetCmd = RegChCmd[OffsetMsb:OffsetLsb];
  localparam offset_t OffsetStatus = RegChStatus[OffsetMsb:OffsetLsb];
  localparam offset_t OffsetSkew = RegChSkew[OffsetMsb:OffsetLsb];
  localparam offset_t OffsetSlew = RegChSlew[OffsetMsb:OffsetLsb];
  localparam offset_t OffsetTimeout = RegChTimeout[OffsetMsb:OffsetLsb];
  localparam offset_t OffsetViolation = RegChViolation[OffsetMsb:OffsetLsb];
  localparam offset_t OffsetClipI = RegChClipI[OffsetMsb:OffsetLsb];
  localparam offset_t OffsetClipQ = RegChClipQ[OffsetMsb:OffsetLsb];
  localparam offset_t OffsetPc = RegChPc[OffsetMsb:OffsetLsb];

  // one rule word per frame
  localparam offset_t OffsetRule = RegChRule[OffsetMsb:OffsetLsb];

  // The IIR words run D_1, B_1, D_2, B_2 from RegChIirD1, and each FIR word
  // holds two taps.
  localparam int IirGroups = 2 * IirSections;
  localparam int IirTermWidth = $clog2(Lanes);
  localparam int IirIndexWidth = $clog2(IirGroups * Lanes);
  localparam int FirWords = FirTaps / 2;
  localparam int FirWordWidth = $clog2(FirWords);

  localparam offset_t OffsetIir = RegChIirD1[OffsetMsb:OffsetLsb];
  localparam offset_t OffsetQmcI = RegChQmcI[OffsetMsb:OffsetLsb];
  localparam offset_t OffsetQmcQ = RegChQmcQ[OffsetMsb:OffsetLsb];
  localparam offset_t OffsetOffset = RegChOffset[OffsetMsb:OffsetLsb];
  localparam offset_t OffsetFirI = RegChFirI[OffsetMsb:OffsetLsb];
  localparam offset_t OffsetFirQ = RegChFirQ[OffsetMsb:OffsetLsb];

  typedef logic [3:0][CoefWidth-1:0] matrix_t;
  typedef logic [FirTaps-1:0][CoefWidth-1:0] fir_taps_t;

  // Identity: m11 = m22 = 1.0 and h[0] = 1.0 in Q2.14
  localparam logic [CoefWidth-1:0] Unity = CoefWidth'(1 << (CoefWidth - 2));
  localparam matrix_t MatrixReset = {Unity, {(2 * CoefWidth) {1'b0}}, Unity};
  localparam fir_taps_t FirReset = fir_taps_t'(Unity);

  offset_t offset;
  logic decoded;
  logic locked;
  logic bad_value;
  logic refused;
  logic write_ok;
  logic ctrl_write;
  logic cmd_write;
  logic violation_write;
  logic rule_access;
  logic [FrameIdWidth-1:0] rule_frame;
  logic iir_access;
  logic [IirIndexWidth-1:0] iir_index;
  logic [IirIndexWidth-IirTermWidth-1:0] iir_group;
  logic [IirTermWidth-1:0] iir_term;
  logic fir_i_access;
  logic fir_q_access;
  logic [FirWordWidth-1:0] fir_word;
  logic iir_gain;
  logic [IirSections-1:0][Lanes-1:0][IirDecayWidth-1:0] decay_words;
  logic [IirSections-1:0][Lanes-1:0][IirGainWidth-1:0] gain_words;
  logic [RegDataWidth-1:0] read_value;

  logic late_flag;
  logic invalid_flag;
  logic [ClipWidth-1:0] clip_i;
  logic [ClipWidth-1:0] clip_q;

  if (ClipWidth > RegDataWidth) begin : g_clip_width_check
    $error("kq_ch_regs: clip counters of %0d bits do not fit a register", ClipWidth);
  end

  // Window matching is done by the crossbar and WSTRB errors by the host port.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bus;
  assign unused_bus = ^{regs.addr, regs.wstrb};
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Decode and locks
  // ===========================================================================

  assign offset = regs.addr[OffsetMsb:OffsetLsb];
  assign rule_access = (offset >> FrameIdWidth) == (OffsetRule >> FrameIdWidth);
  assign rule_frame = offset[FrameIdWidth-1:0];

  assign iir_index = IirIndexWidth'(offset - OffsetIir);
  assign iir_access = (offset >= OffsetIir) && (offset < OffsetIir + offset_t'(IirGroups * Lanes));
  assign iir_group = iir_index[IirIndexWidth-1:IirTermWidth];
  assign iir_term = iir_index[IirTermWidth-1:0];
  assign iir_gain = iir_group[0];
  assign fir_i_access = (offset >> FirWordWidth) == (OffsetFirI >> FirWordWidth);
  assign fir_q_access = (offset >> FirWordWidth) == (OffsetFirQ >> FirWordWidth);
  assign fir_word = offset[FirWordWidth-1:0];

  always_comb begin
    case (offset)
      OffsetCtrl, OffsetCmd, OffsetStatus, OffsetSkew, OffsetSlew, OffsetTimeout,
      OffsetViolation, OffsetClipI, OffsetClipQ, OffsetPc, OffsetQmcI, OffsetQmcQ, OffsetOffset:
      decoded = regs.valid;
      default: decoded = regs.valid && (rule_access || iir_access || fir_i_access || fir_q_access);
    endcase
  end

  // A CTRL write while a swap is armed is refused only when it would change
  // the bank, so the mode bit can still be written then.
  always_comb begin
    case (offset)
      OffsetCtrl: locked = busy || (armed && (regs.wdata[CtrlBankBit] != active_bank));
      OffsetSkew, OffsetSlew: locked = busy;
      default: locked = 1'b0;
    endcase
  end

  assign bad_value       = (offset == OffsetTimeout) && (regs.wdata == '0);
  assign refused         = decoded && regs.write && (locked || bad_value);
  assign write_ok        = decoded && regs.write && !refused;
  assign ctrl_write      = write_ok && (offset == OffsetCtrl);
  assign cmd_write       = write_ok && (offset == OffsetCmd);
  assign violation_write = write_ok && (offset == OffsetViolation);

  // ===========================================================================
  // Settings
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dc_mode         <= 1'b0;
      skew            <= '0;
      slew            <= '0;
      default_timeout <= DefaultTimeout;
    end else if (write_ok) begin
      case (offset)
        OffsetCtrl:    dc_mode <= regs.wdata[CtrlModeBit];
        OffsetSkew:    skew <= regs.wdata[SkewWidth-1:0];
        OffsetSlew:    slew <= regs.wdata[SlewWidth-1:0];
        OffsetTimeout: default_timeout <= regs.wdata[TimeoutWidth-1:0];
        default:       ;
      endcase
    end
  end

  // ===========================================================================
  // Feedback rules
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rule_enable   <= '0;
      rule_polarity <= '0;
      rule_bit      <= '0;
      rule_step     <= '0;
    end else if (write_ok && rule_access) begin
      rule_enable[rule_frame]   <= regs.wdata[RuleEnableBit];
      rule_polarity[rule_frame] <= regs.wdata[RulePolarityBit];
      rule_bit[rule_frame]      <= regs.wdata[RuleBitLsb+:ResultBitWidth];
      rule_step[rule_frame]     <= regs.wdata[RuleStepLsb+:RuleStepWidth];
    end
  end

  // ===========================================================================
  // Conditioning coefficients
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qmc_matrix  <= MatrixReset;
      qmc_offset  <= '0;
      fir_taps_i  <= FirReset;
      fir_taps_q  <= FirReset;
      decay_words <= '0;
      gain_words  <= '0;
    end else if (write_ok) begin
      case (offset)
        OffsetQmcI:   qmc_matrix[1:0] <= regs.wdata;
        OffsetQmcQ:   qmc_matrix[3:2] <= regs.wdata;
        OffsetOffset: qmc_offset <= regs.wdata;
        default: begin
          if (iir_access && iir_gain) begin
            gain_words[iir_group[1]][iir_term] <= regs.wdata[IirGainWidth-1:0];
          end
          if (iir_access && !iir_gain) begin
            decay_words[iir_group[1]][iir_term] <= regs.wdata[IirDecayWidth-1:0];
          end
          if (fir_i_access) begin
            {fir_taps_i[{fir_word, 1'b1}], fir_taps_i[{fir_word, 1'b0}]} <= regs.wdata;
          end
          if (fir_q_access) begin
            {fir_taps_q[{fir_word, 1'b1}], fir_taps_q[{fir_word, 1'b0}]} <= regs.wdata;
          end
        end
      endcase
    end
  end

  assign iir_d = decay_words;
  assign iir_b = gain_words;

  // ===========================================================================
  // Command pulses
  // ===========================================================================

  // Pulses are seen in C+2, so the units act in C+3.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop       <= 1'b0;
      arm        <= 1'b0;
      disarm     <= 1'b0;
      bank_write <= 1'b0;
      bank_value <= 1'b0;
    end else begin
      stop       <= cmd_write && regs.wdata[CmdStopBit];
      arm        <= cmd_write && regs.wdata[CmdArmBit];
      disarm     <= cmd_write && regs.wdata[CmdDisarmBit];
      bank_write <= ctrl_write && (regs.wdata[CtrlBankBit] != active_bank);
      bank_value <= regs.wdata[CtrlBankBit];
    end
  end

  // ===========================================================================
  // Violation flags and clip counters
  // ===========================================================================

  // A clear and a new event in one cycle leave the event counted.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_flag    <= 1'b0;
      invalid_flag <= 1'b0;
      clip_i       <= '0;
      clip_q       <= '0;
    end else begin
      late_flag <= (late_flag && !(violation_write && regs.wdata[ViolationLateBit])) ||
          late_flag_set;
      invalid_flag <= (invalid_flag && !(violation_write && regs.wdata[ViolationInvalidBit])) ||
          invalid_flag_set;
      clip_i <= count_clips(clip_i, write_ok && (offset == OffsetClipI), clip_i_count);
      clip_q <= count_clips(clip_q, write_ok && (offset == OffsetClipQ), clip_q_count);
    end
  end

  function automatic logic [ClipWidth-1:0] count_clips(logic [ClipWidth-1:0] count, logic clear,
                                                       logic [ClipCountWidth-1:0] increment);
    logic [ClipWidth:0] sum;
    sum = {1'b0, clear ? '0 : count} + (ClipWidth + 1)'(increment);
    return sum[ClipWidth] ? ClipMax : sum[ClipWidth-1:0];
  endfunction

  // ===========================================================================
  // Read data and response
  // ===========================================================================

  always_comb begin
    read_value = '0;
    case (offset)
      OffsetCtrl: begin
        read_value[CtrlModeBit] = dc_mode;
        read_value[CtrlBankBit] = active_bank;
      end
      OffsetStatus: begin
        read_value[StatusStateLsb+:$bits(ch_state_e)] = state;
        read_value[StatusBankBit]                     = active_bank;
        read_value[StatusArmedBit]                    = armed;
        read_value[StatusReadyBit]                    = swap_ready;
        read_value[StatusCodeLsb+:$bits(err_code_e)]  = halt_code;
        read_value[StatusAddrLsb+:ProgAddrWidth]      = halt_addr;
      end
      OffsetSkew: read_value[SkewWidth-1:0] = skew;
      OffsetSlew: read_value[SlewWidth-1:0] = slew;
      OffsetTimeout: read_value[TimeoutWidth-1:0] = default_timeout;
      OffsetViolation: begin
        read_value[ViolationLateBit]    = late_flag;
        read_value[ViolationInvalidBit] = invalid_flag;
      end
      OffsetClipI: read_value[ClipWidth-1:0] = clip_i;
      OffsetClipQ: read_value[ClipWidth-1:0] = clip_q;
      OffsetPc: read_value[ProgAddrWidth-1:0] = pc;
      OffsetQmcI: read_value = qmc_matrix[1:0];
      OffsetQmcQ: read_value = qmc_matrix[3:2];
      OffsetOffset: read_value = qmc_offset;
      default: begin
        if (rule_access) begin
          read_value[RuleEnableBit]              = rule_enable[rule_frame];
          read_value[RulePolarityBit]            = rule_polarity[rule_frame];
          read_value[RuleBitLsb+:ResultBitWidth] = rule_bit[rule_frame];
          read_value[RuleStepLsb+:RuleStepWidth] = rule_step[rule_frame];
        end
        if (iir_access && iir_gain) begin
          read_value[IirGainWidth-1:0] = gain_words[iir_group[1]][iir_term];
        end
        if (iir_access && !iir_gain) begin
          read_value[IirDecayWidth-1:0] = decay_words[iir_group[1]][iir_term];
        end
        if (fir_i_access) begin
          read_value = {fir_taps_i[{fir_word, 1'b1}], fir_taps_i[{fir_word, 1'b0}]};
        end
        if (fir_q_access) begin
          read_value = {fir_taps_q[{fir_word, 1'b1}], fir_taps_q[{fir_word, 1'b0}]};
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.ack        <= 1'b0;
      regs.error      <= 1'b0;
      regs.error_code <= ERR_NONE;
      regs.rdata      <= '0;
    end else begin
      regs.ack <= decoded;
      regs.error <= refused;
      regs.error_code <= !refused ? ERR_NONE : locked ? ERR_REG_LOCKED : ERR_REG_VALUE;
      regs.rdata <= (decoded && !regs.write) ? read_value : '0;
    end
  end

endmodule
