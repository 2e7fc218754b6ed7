// =============================================================================
// kq_nco.sv : four-frame NCO with four-lane phasor output
// =============================================================================

module kq_nco
  import kq_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          kq_ctrl_if.sink ctrl,
          kq_iq_if.source phasor
);

  localparam int IncShift = PhaseWidth - FreqWidth;
  localparam int AdvanceShift = IncShift + $clog2(Lanes);

  typedef logic [FreqWidth-1:0] freq_t;

  // frame state
  phase_t acc          [NumFrames];
  freq_t  freq         [NumFrames];
  phase_t off          [NumFrames];

  // frame update
  phase_t acc_start    [NumFrames];
  freq_t  freq_kept    [NumFrames];
  phase_t off_kept     [NumFrames];
  freq_t  freq_now     [NumFrames];
  phase_t off_selected;
  phase_t off_stepped;
  phase_t off_updated;
  phase_t base_acc;
  phase_t base_off;
  phase_t base_step;
  phase_t base_sum;
  phase_t base_carry;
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

  // offset of the current frame
  assign off_selected = off_kept[ctrl.ctrl.frame];
  assign off_stepped  = off_selected + ctrl.ctrl.phase;
  assign off_updated  = ctrl.ctrl.phase_add ? off_stepped : ctrl.ctrl.phase;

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
        off[f]  <= off_kept[f];
      end
      if (ctrl.ctrl.phase_upd) begin
        off[ctrl.ctrl.frame] <= off_updated;
      end
    end
  end

  // ===========================================================================
  // Stage 1: base phase and increments
  // ===========================================================================

  assign base_acc = acc_start[ctrl.ctrl.frame];
  assign base_off = (ctrl.ctrl.phase_upd && !ctrl.ctrl.phase_add) ? '0 : off_selected;
  assign base_step = ctrl.ctrl.phase_upd ? ctrl.ctrl.phase : '0;

  // acc + off + step is summed as carry-save plus one adder. A chained
  // off update and base add would put two carry chains in this stage.
  assign base_sum = base_acc ^ base_off ^ base_step;
  assign base_carry = {
    (base_acc[PhaseWidth-2:0] & base_off[PhaseWidth-2:0])
        | (base_acc[PhaseWidth-2:0] & base_step[PhaseWidth-2:0])
        | (base_off[PhaseWidth-2:0] & base_step[PhaseWidth-2:0]),
    1'b0
  };

  assign inc_now = phase_t'(freq_now[ctrl.ctrl.frame]) << IncShift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base       <= '0;
      inc        <= '0;
      inc_triple <= '0;
    end else begin
      base       <= base_sum + base_carry;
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

endmodule
