// =============================================================================
// kq_ch_regs_chk.sv : bound assertions for kq_ch_regs
// =============================================================================

module kq_ch_regs_chk
  import kq_pkg::*;
#(
    parameter int ClipWidth = RegDataWidth,

    localparam int ClipCountWidth = $clog2(Lanes + 1),
    localparam int RuleStepWidth  = 16,
    localparam int CoefBits       = 1024
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           valid,
    input logic                           write,
    input logic      [               7:2] addr,
    input logic      [  RegDataWidth-1:0] wdata,
    input logic                           ack,
    input logic                           error,
    input err_code_e                      error_code,
    input logic                           busy,
    input logic                           armed,
    input logic                           active_bank,
    input logic                           dc_mode,
    input logic      [     SkewWidth-1:0] skew,
    input logic      [     SlewWidth-1:0] slew,
    input logic      [  TimeoutWidth-1:0] default_timeout,
    input logic                           stop,
    input logic                           arm,
    input logic                           disarm,
    input logic                           bank_write,
    input logic      [ClipCountWidth-1:0] clip_i_count,
    input logic      [ClipCountWidth-1:0] clip_q_count,
    input logic      [     ClipWidth-1:0] clip_i,
    input logic      [     ClipWidth-1:0] clip_q,

    input logic [NumFrames-1:0]                     rule_enable,
    input logic [NumFrames-1:0]                     rule_polarity,
    input logic [NumFrames-1:0][ResultBitWidth-1:0] rule_bit,
    input logic [NumFrames-1:0][ RuleStepWidth-1:0] rule_step,

    input logic [CoefBits-1:0] coefficients
);

  localparam int CtrlBankBit = 1;

  // one rule word per frame
  localparam logic [7:0] RegChRuleEnd = RegChRule + 8'(4 * NumFrames);

  // Coefficient words from the IIR at 0x50 to the last FIR_Q word at 0xdc,
  // with a hole at 0x9c
  localparam logic [7:0] RegChCoef = 8'h50;
  localparam logic [7:0] RegChCoefEnd = 8'he0;
  localparam logic [7:0] RegChHole = 8'h9c;

  // Reset image, listed from the last IIR B word down to QMC_I
  localparam logic [CoefBits-1:0] CoefReset = {
    416'd0, 240'd0, 16'h4000, 240'd0, 16'h4000, 32'd0, 32'h4000_0000, 32'h0000_4000
  };

  logic [7:0] offset;
  logic known;
  logic settings_write;
  logic [SkewWidth+SlewWidth:0] locked_settings;
  logic [SkewWidth+SlewWidth+TimeoutWidth:0] settings;
  logic [3:0] pulses;
  logic bank_change;
  logic [ClipWidth-1:0] clip_i_model;
  logic [ClipWidth-1:0] clip_q_model;
  logic model_valid;
  logic rule_write;
  logic coef_write;
  logic [$bits(rule_enable)+$bits(rule_polarity)+$bits(rule_bit)+$bits(rule_step)-1:0] rules;

  assign offset = {addr, 2'b00};

  always_comb begin
    case (offset)
      RegChCtrl, RegChCmd, RegChStatus, RegChSkew, RegChSlew, RegChTimeout, RegChViolation,
      RegChClipI, RegChClipQ, RegChPc:
      known = 1'b1;
      default: known = ((offset >= RegChRule) && (offset < RegChRuleEnd)) || coef_offset(offset);
    endcase
  end

  assign locked_settings = {dc_mode, skew, slew};
  assign settings = {locked_settings, default_timeout};
  assign pulses = {stop, arm, disarm, bank_write};
  assign rules = {rule_enable, rule_polarity, rule_bit, rule_step};
  assign rule_write = valid && write && (offset >= RegChRule) && (offset < RegChRuleEnd);
  assign coef_write = valid && write && coef_offset(offset);
  assign bank_change = (wdata[CtrlBankBit] != active_bank);
  assign settings_write = valid && write &&
      (offset == RegChCtrl || offset == RegChSkew || offset == RegChSlew);

  // Reference counters, cleared first and then counted
  always_ff @(posedge clk) begin
    model_valid  <= rst_n;
    clip_i_model <= add_clips(clip_i, valid && write && offset == RegChClipI, clip_i_count);
    clip_q_model <= add_clips(clip_q, valid && write && offset == RegChClipQ, clip_q_count);
  end

  function automatic logic coef_offset(logic [7:0] value);
    return (value >= RegChCoef) && (value < RegChCoefEnd) && (value != RegChHole);
  endfunction

  function automatic logic [ClipWidth-1:0] add_clips(logic [ClipWidth-1:0] count, logic clear,
                                                     logic [ClipCountWidth-1:0] increment);
    logic [ClipWidth-1:0] base;
    base = clear ? '0 : count;
    if (base > ~ClipWidth'(increment)) begin
      return '1;
    end
    return base + ClipWidth'(increment);
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Response timing
  // ===========================================================================

  a_ack_known :
  assert property (valid && known |=> ack)
  else $error("kq_ch_regs_chk: no ack for offset %h", $past(offset));

  a_ack_unknown :
  assert property (valid && !known |=> !ack)
  else $error("kq_ch_regs_chk: ack for undecoded offset %h", $past(offset));

  a_ack_request :
  assert property (ack |-> $past(valid))
  else $error("kq_ch_regs_chk: ack without a request");

  a_error_write :
  assert property (error |-> ack && $past(write))
  else $error("kq_ch_regs_chk: error on a read or without ack");

  a_error_code :
  assert property (ack |-> error == (error_code != ERR_NONE))
  else $error("kq_ch_regs_chk: error flag and code %s disagree", error_code.name());

  // ===========================================================================
  // Locks and values
  // ===========================================================================

  a_busy_locked :
  assert property (settings_write && busy |=> error && error_code == ERR_REG_LOCKED)
  else $error("kq_ch_regs_chk: setting written while busy");

  a_bank_locked :
  assert property (valid && write && offset == RegChCtrl && armed && bank_change
                   |=> error && error_code == ERR_REG_LOCKED)
  else $error("kq_ch_regs_chk: bank select written while armed");

  a_timeout_value :
  assert property (valid && write && offset == RegChTimeout && wdata == '0
                   |=> error && error_code == ERR_REG_VALUE)
  else $error("kq_ch_regs_chk: zero timeout accepted");

  a_rule_free :
  assert property (rule_write |=> ack && !error)
  else $error("kq_ch_regs_chk: feedback rule write refused");

  a_coef_free :
  assert property (coef_write |=> ack && !error)
  else $error("kq_ch_regs_chk: coefficient write refused");

  a_timeout_nonzero :
  assert property (default_timeout != '0)
  else $error("kq_ch_regs_chk: default timeout is zero");

  // ===========================================================================
  // Refused writes
  // ===========================================================================

  a_refused_no_change :
  assert property (ack && error |-> $stable(settings) && pulses == '0)
  else $error("kq_ch_regs_chk: refused write changed state");

  a_settings_held :
  assert property ($past(rst_n) && $past(busy) |-> $stable(locked_settings) && !bank_write)
  else $error("kq_ch_regs_chk: setting changed while busy");

  a_rules_held :
  assert property ($past(rst_n) && !$past(rule_write) |-> $stable(rules))
  else $error("kq_ch_regs_chk: feedback rules changed without a rule write");

  a_coef_held :
  assert property ($past(rst_n) && !$past(coef_write) |-> $stable(coefficients))
  else $error("kq_ch_regs_chk: coefficients changed without a coefficient write");

  a_coef_reset :
  assert property (disable iff (1'b0) !rst_n |=> coefficients == CoefReset)
  else $error("kq_ch_regs_chk: coefficients not at their identity after reset");

  // ===========================================================================
  // Clip counters
  // ===========================================================================

  a_clip_i_count :
  assert property (model_valid |-> clip_i == clip_i_model)
  else $error("kq_ch_regs_chk: CLIP_I %0d, expected %0d", clip_i, clip_i_model);

  a_clip_q_count :
  assert property (model_valid |-> clip_q == clip_q_model)
  else $error("kq_ch_regs_chk: CLIP_Q %0d, expected %0d", clip_q, clip_q_model);

endmodule

bind kq_ch_regs kq_ch_regs_chk #(
    .ClipWidth(ClipWidth)
) u_kq_ch_regs_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .valid          (regs.valid),
    .write          (regs.write),
    .addr           (regs.addr[7:2]),
    .wdata          (regs.wdata),
    .ack            (regs.ack),
    .error          (regs.error),
    .error_code     (regs.error_code),
    .busy           (busy),
    .armed          (armed),
    .active_bank    (active_bank),
    .dc_mode        (dc_mode),
    .skew           (skew),
    .slew           (slew),
    .default_timeout(default_timeout),
    .stop           (stop),
    .arm            (arm),
    .disarm         (disarm),
    .bank_write     (bank_write),
    .clip_i_count   (clip_i_count),
    .clip_q_count   (clip_q_count),
    .clip_i         (clip_i),
    .clip_q         (clip_q),
    .rule_enable    (rule_enable),
    .rule_polarity  (rule_polarity),
    .rule_bit       (rule_bit),
    .rule_step      (rule_step),
    .coefficients   ({iir_b, iir_d, fir_taps_q, fir_taps_i, qmc_offset, qmc_matrix})
);
