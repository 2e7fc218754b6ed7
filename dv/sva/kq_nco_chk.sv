// =============================================================================
// kq_nco_chk.sv : bound assertions for kq_nco
// =============================================================================

module kq_nco_chk
  import kq_pkg::*;
#(
    localparam int RuleShift = 16,
    localparam int RuleStepWidth = PhaseWidth - RuleShift
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            frames_clear,
    input logic        [FrameIdWidth-1:0]                  frame,
    input logic                                            freq_upd,
    input logic        [   FreqWidth-1:0]                  freq,
    input logic                                            phase_upd,
    input logic                                            phase_add,
    input phase_t                                          phase,
    input logic signed [       Lanes-1:0][SincosWidth-1:0] phasor_i,
    input logic signed [       Lanes-1:0][SincosWidth-1:0] phasor_q,
    input logic                                            phasor_zero,
    input logic                                            phasor_clear,
    input phase_t                                          sample_phase[    Lanes],
    input phase_t                                          offset      [NumFrames],

    // outcome view and feedback rules
    input logic [NumResultBits-1:0]                     delivered,
    input logic [NumResultBits-1:0]                     valid,
    input logic [NumResultBits-1:0]                     invalid,
    input logic [NumResultBits-1:0]                     value,
    input logic [    NumFrames-1:0]                     rule_enable,
    input logic [    NumFrames-1:0]                     rule_polarity,
    input logic [    NumFrames-1:0][ResultBitWidth-1:0] rule_bit,
    input logic [    NumFrames-1:0][ RuleStepWidth-1:0] rule_step
);

  localparam longint Peak = (1 << (SincosWidth - 1)) - 1;

  // A sweep of every table index and residual stays within 1.9 LSB of
  // radius Peak, so a slack of two never fires on a correct phasor.
  localparam longint RadiusSlack = 2;
  localparam longint MinSquare = (Peak - RadiusSlack) * (Peak - RadiusSlack);
  localparam longint MaxSquare = (Peak + RadiusSlack) * (Peak + RadiusSlack);

  // Check the magnitude from the fourth cycle after reset, because the sine
  // stages hold zero until then.
  localparam int FillCycles = 4;

  phase_t cleared_base;
  phase_t cleared_inc;
  logic [FillCycles-1:0] filled;
  phase_t rule_add[NumFrames];
  phase_t offset_expected[NumFrames];
  phase_t offset_model[NumFrames];
  logic model_valid;

  // Reference offsets, in the order clear, STP, rule step
  always_comb begin
    for (int f = 0; f < NumFrames; f++) begin
      offset_expected[f] = frames_clear ? '0 : offset[f];
      if (phase_upd && int'(frame) == f) begin
        offset_expected[f] = phase_add ? offset_expected[f] + phase : phase;
      end
      offset_expected[f] = offset_expected[f] + rule_add[f];
    end
  end

  // Reference rule steps, taken from the view one cycle before delivery
  always_ff @(posedge clk) begin
    for (int f = 0; f < NumFrames; f++) begin
      if (!rst_n) begin
        rule_add[f] <= '0;
      end else if (rule_enable[f] && delivered[rule_bit[f]] && valid[rule_bit[f]] &&
                   !invalid[rule_bit[f]] && value[rule_bit[f]] == rule_polarity[f]) begin
        rule_add[f] <= phase_t'(rule_step[f]) << RuleShift;
      end else begin
        rule_add[f] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    model_valid  <= rst_n;
    offset_model <= offset_expected;
  end

  assign cleared_base = (phase_upd ? phase : '0) + rule_add[frame];
  assign cleared_inc  = freq_upd ? phase_t'(freq) << (PhaseWidth - FreqWidth) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filled <= '0;
    end else begin
      filled <= {filled[FillCycles-2:0], 1'b1};
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Control word
  // ===========================================================================

  a_ctrl_known :
  assert property (!$isunknown({frames_clear, frame, freq_upd, phase_upd}))
  else $error("kq_nco_chk: unknown frame control");

  a_freq_known :
  assert property (freq_upd |-> !$isunknown(freq))
  else $error("kq_nco_chk: unknown frequency with freq_upd");

  a_phase_known :
  assert property (phase_upd |-> !$isunknown({phase_add, phase}))
  else $error("kq_nco_chk: unknown phase with phase_upd");

  a_rules_known :
  assert property (!$isunknown({rule_enable, rule_bit, delivered}))
  else $error("kq_nco_chk: unknown rule enables, rule bits or delivery strobes");

  // ===========================================================================
  // Frame offsets
  // ===========================================================================

  for (genvar f = 0; f < NumFrames; f++) begin : g_frame
    a_offset :
    assert property (model_valid |-> offset[f] == offset_model[f])
    else $error("kq_nco_chk: frame %0d offset %h, expected %h", f, offset[f], offset_model[f]);
  end

  // ===========================================================================
  // Sample phases
  // ===========================================================================

  a_lane_spacing :
  assert property (sample_phase[2] - sample_phase[1] == sample_phase[1] - sample_phase[0]
                   && sample_phase[3] - sample_phase[2] == sample_phase[1] - sample_phase[0])
  else $error("kq_nco_chk: sample phases not evenly spaced");

  a_clear_base :
  assert property (frames_clear |-> ##2 sample_phase[0] == $past(cleared_base, 2))
  else $error("kq_nco_chk: frame clear did not restart the phase with STP and rule step");

  a_clear_inc :
  assert property (frames_clear |-> ##2 sample_phase[1] - sample_phase[0] == $past(cleared_inc, 2))
  else $error("kq_nco_chk: frame clear did not restart the increment");

  // ===========================================================================
  // Phasor
  // ===========================================================================

  a_phasor_known :
  assert property (!$isunknown({phasor_i, phasor_q}))
  else $error("kq_nco_chk: unknown phasor");

  a_phasor_flags :
  assert property (!phasor_zero && !phasor_clear)
  else $error("kq_nco_chk: zero or clear set on the phasor");

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic signed [SincosWidth-1:0] cosine;
    logic signed [SincosWidth-1:0] sine;
    longint magnitude;

    assign cosine = phasor_i[lane];
    assign sine = phasor_q[lane];
    assign magnitude = longint'(cosine) * longint'(cosine) + longint'(sine) * longint'(sine);

    a_range :
    assert property (longint'(cosine) >= -Peak && longint'(sine) >= -Peak)
    else $error("kq_nco_chk: lane %0d below -%0d", lane, Peak);

    a_magnitude :
    assert property (filled[FillCycles-1] |-> magnitude >= MinSquare && magnitude <= MaxSquare)
    else $error("kq_nco_chk: lane %0d magnitude squared %0d out of range", lane, magnitude);
  end

endmodule

bind kq_nco kq_nco_chk u_kq_nco_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .frames_clear (ctrl.ctrl.frames_clear),
    .frame        (ctrl.ctrl.frame),
    .freq_upd     (ctrl.ctrl.freq_upd),
    .freq         (ctrl.ctrl.freq),
    .phase_upd    (ctrl.ctrl.phase_upd),
    .phase_add    (ctrl.ctrl.phase_add),
    .phase        (ctrl.ctrl.phase),
    .phasor_i     (phasor.i),
    .phasor_q     (phasor.q),
    .phasor_zero  (phasor.zero),
    .phasor_clear (phasor.clear),
    .sample_phase (sample_phase),
    .offset       (off),
    .delivered    (outcome.delivered),
    .valid        (outcome.valid),
    .invalid      (outcome.invalid),
    .value        (outcome.value),
    .rule_enable  (rule_enable),
    .rule_polarity(rule_polarity),
    .rule_bit     (rule_bit),
    .rule_step    (rule_step)
);
