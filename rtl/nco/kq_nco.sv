// =============================================================================
// kq_nco.sv : four-frame NCO with four-lane phasor output
// =============================================================================

module kq_nco
  import kq_pkg::*;
#(
    localparam int RuleShift = 16,
    localparam int RuleStepWidth = PhaseWidth - RuleShift
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
          kq_ctrl_if.sink                                           ctrl,
          kq_outcome_if.channel                                     outcome,
    input logic                 [NumFrames-1:0]                     rule_enable,
    input logic                 [NumFrames-1:0]                     rule_polarity,
    input logic                 [NumFrames-1:0][ResultBitWidth-1:0] rule_bit,
    input logic                 [NumFrames-1:0][ RuleStepWidth-1:0] rule_step,
          kq_iq_if.source                                           phasor
);

  localparam int IncShift = PhaseWidth - FreqWidth;
  localparam int AdvanceShift = IncShift + $clog2(Lanes);

  typedef logic [FreqWidth-1:0] freq_t;

  typedef struct packed {
    phase_t sum;
    phase_t carry;
  } carry_save_t;

  // frame state
  phase_t acc          [NumFrames];
  freq_t  freq         [NumFrames];
  phase_t off          [NumFrames];

  // frame update
  phase_t acc_start    [NumFrames];
  freq_t  freq_kept    [NumFrames];
  phase_t off_kept     [NumFrames];
  freq_t  freq_now     [NumFrames];
  phase_t off_now      [NumFrames];
  phase_t off_selected;
  phase_t base_acc;
  phase_t base_off;
  phase_t base_step;
  phase_t inc_now;

  // pipeline
  phase_t base;
  phase_t inc;
  phase_t inc_triple;
  phase_t sample_phase [    Lanes];

  // ===========================================================================
  // Stage 1: frame state
  // ===========================================================================

  // Clear zeroes every frame ahead of the updates of the same cycle.
  always_comb begin
    for (int f = 0; f < NumFrames; f++) begin
      acc_start[f] = ctrl.ctrl.frames_clear ? '0 : acc[f];
      freq_kept[f] = ctrl.ctrl.frames_clear ? '0 : freq[f];
      off_kept[f]  = ctrl.ctrl.frames_clear ? '0 : off[f];
      freq_now[f]  = freq_kept[f];
    end
    if (ctrl.ctrl.freq_upd) begin
      freq_now[ctrl.ctrl.frame] = ctrl.ctrl.freq;
    end
  end

  // ===========================================================================
  // Feedback rules
  // ===========================================================================

  logic   [NumResultBits-1:0]                    delivered_valid;
  logic   [    NumFrames-1:0]                    rule_hit;
  logic   [    NumFrames-1:0][RuleStepWidth-1:0] rule_due;
  phase_t                                        rule_add        [NumFrames];

  // The view shows the deliveries of the next cycle, so the hits are taken
  // here and their steps are registered for the delivery cycle.
  assign delivered_valid = outcome.delivered & outcome.valid & ~outcome.invalid;

  for (genvar f = 0; f < NumFrames; f++) begin : g_rule
    assign rule_hit[f] = rule_enable[f] && delivered_valid[rule_bit[f]] &&
        (outcome.value[rule_bit[f]] == rule_polarity[f]);
    assign rule_add[f] = {rule_due[f], RuleShift'(0)};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rule_due <= '0;
    end else begin
      for (int f = 0; f < NumFrames; f++) begin
        rule_due[f] <= rule_hit[f] ? rule_step[f] : '0;
      end
    end
  end

  // ===========================================================================
  // Stage 1: frame update
  // ===========================================================================

  // STP first, then the rule step, in one carry-save row and one adder
  always_comb begin
    for (int f = 0; f < NumFrames; f++) begin
      logic        stepped;
      phase_t      kept;
      phase_t      phase;
      carry_save_t row;
      stepped    = ctrl.ctrl.phase_upd && (ctrl.ctrl.frame == FrameIdWidth'(f));
      kept       = (stepped && !ctrl.ctrl.phase_add) ? '0 : off_kept[f];
      phase      = stepped ? ctrl.ctrl.phase : '0;
      row        = carry_save(kept, phase, rule_add[f]);
      off_now[f] = row.sum + row.carry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int f = 0; f < NumFrames; f++) begin
        acc[f]  <= '0;
        freq[f] <= '0;
        off[f]  <= '0;
      end
    end else begin
      for (int f = 0; f < NumFrames; f++) begin
        acc[f]  <= acc_start[f] + (phase_t'(freq_now[f]) << AdvanceShift);
        freq[f] <= freq_now[f];
        off[f]  <= off_now[f];
      end
    end
  end

  // ===========================================================================
  // Stage 1: base phase and increments
  // ===========================================================================

  assign off_selected = off_kept[ctrl.ctrl.frame];
  assign base_acc = acc_start[ctrl.ctrl.frame];
  assign base_off = (ctrl.ctrl.phase_upd && !ctrl.ctrl.phase_add) ? '0 : off_selected;
  assign base_step = ctrl.ctrl.phase_upd ? ctrl.ctrl.phase : '0;

  // acc + off + step + rule is summed as two carry-save rows plus one adder.
  // A chained off update and base add would put two carry chains in this
  // stage.
  carry_save_t base_row;
  carry_save_t base_rule_row;

  assign base_row      = carry_save(base_acc, base_off, base_step);
  assign base_rule_row = carry_save(base_row.sum, base_row.carry, rule_add[ctrl.ctrl.frame]);

  assign inc_now       = phase_t'(freq_now[ctrl.ctrl.frame]) << IncShift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base       <= '0;
      inc        <= '0;
      inc_triple <= '0;
    end else begin
      base       <= base_rule_row.sum + base_rule_row.carry;
      inc        <= inc_now;
      inc_triple <= inc_now + (inc_now << 1);
    end
  end

  // ===========================================================================
  // Stage 2: sample phases
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        sample_phase[lane] <= '0;
      end
    end else begin
      sample_phase[0] <= base;
      sample_phase[1] <= base + inc;
      sample_phase[2] <= base + (inc << 1);
      sample_phase[3] <= base + inc_triple;
    end
  end

  // ===========================================================================
  // Stages 3 to 5: sine and cosine
  // ===========================================================================

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    kq_sincos u_sincos (
        .clk   (clk),
        .rst_n (rst_n),
        .phase (sample_phase[lane]),
        .sine  (phasor.q[lane]),
        .cosine(phasor.i[lane])
    );
  end

  assign phasor.zero  = 1'b0;
  assign phasor.clear = 1'b0;

  // ===========================================================================
  // Functions
  // ===========================================================================

  function automatic carry_save_t carry_save(phase_t a, phase_t b, phase_t c);
    carry_save_t row;
    row.sum = a ^ b ^ c;
    row.carry = {
      (a[PhaseWidth-2:0] & b[PhaseWidth-2:0]) | (a[PhaseWidth-2:0] & c[PhaseWidth-2:0])
          | (b[PhaseWidth-2:0] & c[PhaseWidth-2:0]),
      1'b0
    };
    return row;
  endfunction

endmodule
