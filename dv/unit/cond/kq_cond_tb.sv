// =============================================================================
// kq_cond_tb.sv : conditioning chain, skew, exact-zero and clip test
// =============================================================================

module kq_cond_tb;
  import kq_pkg::*;
  import kq_cond_ref_pkg::*;

  localparam int ClipCountWidth = $clog2(Lanes + 1);

  // Cycles from the stage 9 input to the DAC and to the clip count, and from
  // the input to the FIR and IIR inputs, where those units take coefficients
  localparam int InputToDac = 10;
  localparam int InputToClip = 8;
  localparam int InputToFir = 2;
  localparam int InputToIir = 5;

  localparam int FixedSkews = 6;
  localparam int FixedSkew[FixedSkews] = '{0, 1, 3, 4, 5, 255};
  localparam int RandomRuns = 20;
  localparam int ResetCycles = 4;
  localparam int GapCycles = 80;
  localparam int DataCycles = 500;
  localparam int MidResetCycles = 3;
  localparam int MaxCycles = 24576;
  localparam int WatchdogCycles = MaxCycles - 10;

  localparam int MaskPerMille = 40;
  localparam int HeldMaskPerMille = 5;
  localparam int MaxMaskRun = 12;
  localparam int ExtremePercent = 10;
  localparam int ChangePerMille = 15;
  localparam int MaxHold = 64;
  localparam int MinCheckedSamples = 40000;
  localparam int MinClippedSamples = 2000;
  localparam int MinMaskedSamples = 5000;
  localparam int MinFirClamps = 200;
  localparam int MinIirClamps = 200;
  localparam int MinChanges = 50;

  typedef enum int {
    PROFILE_IDENTITY,
    PROFILE_MILD,
    PROFILE_WIDE
  } profile_e;

  logic clk;
  logic rst_n;
  int cycle;
  int errors;

  logic dc_mode;
  logic [SkewWidth-1:0] skew;
  logic [3:0][CoefWidth-1:0] qmc_matrix;
  logic [1:0][SampleWidth-1:0] qmc_offset;
  logic [FirTaps-1:0][CoefWidth-1:0] fir_taps_i;
  logic [FirTaps-1:0][CoefWidth-1:0] fir_taps_q;
  logic [IirSections-1:0][Lanes-1:0][IirDecayWidth-1:0] iir_d;
  logic [IirSections-1:0][Lanes-1:0][IirGainWidth-1:0] iir_b;
  logic [Lanes-1:0][SampleWidth-1:0] dac_i;
  logic [Lanes-1:0][SampleWidth-1:0] dac_q;
  logic [ClipCountWidth-1:0] clip_i_count;
  logic [ClipCountWidth-1:0] clip_q_count;

  kq_iq_if #(.Width(SampleWidth)) stage9 ();

  kq_cond u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in          (stage9),
      .dc_mode     (dc_mode),
      .skew        (skew),
      .qmc_matrix  (qmc_matrix),
      .qmc_offset  (qmc_offset),
      .fir_taps_i  (fir_taps_i),
      .fir_taps_q  (fir_taps_q),
      .iir_d       (iir_d),
      .iir_b       (iir_b),
      .dac_i       (dac_i),
      .dac_q       (dac_q),
      .clip_i_count(clip_i_count),
      .clip_q_count(clip_q_count)
  );

  // ===========================================================================
  // Reference
  // ===========================================================================

  // Stage 9 words and model results by input cycle
  longint in_i[MaxCycles][Lanes];
  longint in_q[MaxCycles][Lanes];
  bit word_zero[MaxCycles];
  int latest_reset[MaxCycles];
  longint x1_i[MaxCycles][Lanes];
  longint x1_q[MaxCycles][Lanes];
  iir_state_t iir_state[MaxCycles];
  logic [SampleWidth-1:0] out_i[MaxCycles][Lanes];
  logic [SampleWidth-1:0] out_q[MaxCycles][Lanes];
  int clips_i[MaxCycles];
  int clips_q[MaxCycles];

  // Coefficients present at the ports in each cycle
  coef_t coef_sets[$];
  int coef_at[MaxCycles];
  profile_e profile;
  int pending_set;
  int mask_run;
  bit held;
  int hold_left;
  logic [SampleWidth-1:0] held_i;
  logic [SampleWidth-1:0] held_q;

  int checked_samples;
  int masked_samples;
  int clipped_samples;
  int fir_clamps;
  int iir_clamps;
  int changes;

  // A word counts as masked for a later word when a reset came in between.
  function automatic bit hidden(int word, int reset_cycle);
    return word < 0 || word_zero[word] || word <= reset_cycle;
  endfunction

  // Word w takes its matrix in cycle w, its FIR taps in cycle w + 2 and its
  // IIR coefficients in cycle w + 5, so the model runs five cycles behind.
  always @(posedge clk) begin
    if (cycle >= InputToIir) begin
      model_word(cycle - InputToIir);
    end
  end

  task automatic model_word(int word);
    coef_t      matrix_coef;
    coef_t      fir_coef;
    coef_t      iir_coef;
    bit         masked;
    longint     window_i    [FirTaps];
    longint     window_q    [FirTaps];
    longint     x2_i        [  Lanes];
    longint     x2_q        [  Lanes];
    longint     x3_i        [  Lanes];
    longint     value;
    iir_state_t state;

    matrix_coef = coef_sets[coef_at[word]];
    fir_coef    = coef_sets[coef_at[word+InputToFir]];
    iir_coef    = coef_sets[coef_at[word+InputToIir]];
    masked      = hidden(word, latest_reset[word]);

    for (int lane = 0; lane < Lanes; lane++) begin
      qmc(matrix_coef, in_i[word][lane], in_q[word][lane], x1_i[word][lane], x1_q[word][lane]);
    end

    for (int lane = 0; lane < Lanes; lane++) begin
      for (int k = 0; k < FirTaps; k++) begin
        int sample;
        int source;
        sample = Lanes * word + lane - k;
        source = (sample < 0) ? -1 : sample / Lanes;
        if (source == word ? masked : hidden(source, latest_reset[word])) begin
          window_i[k] = 0;
          window_q[k] = 0;
        end else begin
          window_i[k] = x1_i[source][sample%Lanes];
          window_q[k] = x1_q[source][sample%Lanes];
        end
      end
      value = fir(fir_coef.fir_i, window_i);
      if (!masked && !fits(value, X2Width)) fir_clamps++;
      x2_i[lane] = clamp(value, X2Width);
      value = fir(fir_coef.fir_q, window_q);
      if (!masked && !fits(value, X2Width)) fir_clamps++;
      x2_q[lane] = clamp(value, X2Width);
    end

    state.value  = '{default: 0};
    state.clamps = 0;
    if (iir_coef.dc_mode) begin
      if (!hidden(word - 1, latest_reset[word])) begin
        state = iir_state[word-1];
      end
      state = iir(iir_coef, x2_i, state, x3_i);
      if (!masked) iir_clamps += state.clamps;
    end else begin
      x3_i = x2_i;
    end
    iir_state[word] = state;

    clips_i[word]   = 0;
    clips_q[word]   = 0;
    for (int lane = 0; lane < Lanes; lane++) begin
      out_i[word][lane] = SampleWidth'(clamp(x3_i[lane], SampleWidth));
      out_q[word][lane] = SampleWidth'(clamp(x2_q[lane], SampleWidth));
      clips_i[word] += int'(!fits(x3_i[lane], SampleWidth));
      clips_q[word] += int'(!fits(x2_q[lane], SampleWidth));
    end
  endtask

  // Output sample n is input sample n - skew, counted from lane 0 of the
  // input word that reaches the DAC InputToDac cycles later.
  function automatic void expect_lane(int dac_cycle, int lane, output logic [SampleWidth-1:0] i,
                                      output logic [SampleWidth-1:0] q, output bit masked);
    int sample;
    int word;
    sample = Lanes * (dac_cycle - InputToDac) + lane - int'(skew);
    word   = (sample < 0) ? -1 : sample / Lanes;
    masked = word <= latest_reset[dac_cycle-1] || word_zero[word];
    i      = masked ? '0 : out_i[word][sample%Lanes];
    q      = masked ? '0 : out_q[word][sample%Lanes];
  endfunction

  function automatic void expect_clips(int clip_cycle, output int clip_i, output int clip_q);
    int word;
    word   = clip_cycle - InputToClip;
    clip_i = (word <= latest_reset[clip_cycle-1] || word_zero[word]) ? 0 : clips_i[word];
    clip_q = (word <= latest_reset[clip_cycle-1] || word_zero[word]) ? 0 : clips_q[word];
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
      $display("FAIL kq_cond_tb: watchdog expired at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // ===========================================================================
  // Output check
  // ===========================================================================

  initial begin
    logic [SampleWidth-1:0] i;
    logic [SampleWidth-1:0] q;
    bit masked;
    int clip_i;
    int clip_q;
    forever begin
      @(negedge clk);
      if (cycle > InputToDac) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          expect_lane(cycle, lane, i, q, masked);
          if (dac_i[lane] !== i || dac_q[lane] !== q) begin
            $display("FAIL cycle %0d lane %0d skew %0d: DAC %h %h, expected %h %h", cycle, lane,
                     skew, dac_i[lane], dac_q[lane], i, q);
            errors++;
          end
          if (masked) begin
            masked_samples++;
          end else begin
            checked_samples++;
          end
        end

        expect_clips(cycle, clip_i, clip_q);
        if (int'(clip_i_count) != clip_i || int'(clip_q_count) != clip_q) begin
          $display("FAIL cycle %0d: clip counts %0d %0d, expected %0d %0d", cycle, clip_i_count,
                   clip_q_count, clip_i, clip_q);
          errors++;
        end
        clipped_samples += clip_i + clip_q;
      end
    end
  end

  // ===========================================================================
  // Coefficients
  // ===========================================================================

  function automatic longint draw_signed(int width, longint limit);
    longint value;
    value = signed_field(longint'({$urandom, $urandom}), width);
    return (limit == 0) ? value : value % (limit + 1);
  endfunction

  function automatic coef_t draw_matrix(coef_t coef, profile_e kind);
    if (kind == PROFILE_WIDE) begin
      for (int index = 0; index < 4; index++) coef.matrix[index] = draw_signed(CoefWidth, 0);
      coef.offset = '{draw_signed(SampleWidth, 0), draw_signed(SampleWidth, 0)};
    end else begin
      coef.matrix = '{
          Unity + draw_signed(CoefWidth, 4096),
          draw_signed(CoefWidth, 4096),
          draw_signed(CoefWidth, 4096),
          Unity + draw_signed(CoefWidth, 4096)
      };
      coef.offset = '{draw_signed(SampleWidth, 2048), draw_signed(SampleWidth, 2048)};
    end
    return coef;
  endfunction

  function automatic coef_t draw_taps(coef_t coef, profile_e kind, bit rail_q);
    longint taps[FirTaps];
    bit coherent;
    // A DC run drives its I taps to the rail, because only a FIR output near
    // full scale moves an IIR state far enough to reach its clamp.
    coherent = (kind == PROFILE_WIDE) && ((coef.dc_mode && !rail_q) || ($urandom_range(1) == 1));
    for (int k = 0; k < FirTaps; k++) begin
      taps[k] = draw_signed(CoefWidth, (kind == PROFILE_WIDE) ? 0 : 1024);
    end
    if (coherent) begin
      taps[0] = draw_large(CoefWidth);
      for (int k = 1; k < FirTaps; k++) begin
        taps[k] = (taps[0] < 0) ? -(taps[k] & 'h7fff) : (taps[k] & 'h7fff);
      end
    end
    if (kind != PROFILE_WIDE) taps[0] += Unity;
    if (rail_q) coef.fir_q = taps;
    else coef.fir_i = taps;
    return coef;
  endfunction

  // Large coefficients of one sign, and decays within 64 LSB of zero, drive
  // held inputs into the clamps.
  function automatic longint draw_large(int width);
    longint magnitude;
    magnitude = (longint'(1) << (width - 2)) + longint'($urandom_range((1 << (width - 2)) - 1));
    return ($urandom_range(1) == 1) ? magnitude : -magnitude;
  endfunction

  function automatic longint small_decay();
    return longint'($urandom_range(63));
  endfunction

  function automatic longint draw_decay();
    return longint'($urandom_range((1 << IirDecayWidth) - 1));
  endfunction

  function automatic coef_t draw_iir(coef_t coef, profile_e kind);
    real a[IirSections];
    real g[IirSections];
    if (kind == PROFILE_WIDE) begin
      for (int k = 0; k < IirSections; k++) begin
        bit coherent;
        coherent = (k == 0) || ($urandom_range(1) == 1);
        for (int p = 0; p < Lanes; p++) begin
          coef.iir_d[k][p] = coherent ? small_decay() : draw_decay();
          coef.iir_b[k][p] = coherent ? draw_large(IirGainWidth) : draw_signed(IirGainWidth, 0);
          if (coherent && p > 0 && (coef.iir_b[k][p] < 0) != (coef.iir_b[k][0] < 0)) begin
            coef.iir_b[k][p] = -coef.iir_b[k][p];
          end
        end
      end
      return coef;
    end
    a = '{0.999, 0.985 + 0.014 * real'($urandom_range(100)) / 100.0};
    g = '{
        0.02 * (real'($urandom_range(200)) / 100.0 - 1.0),
        0.1 * (real'($urandom_range(200)) / 100.0 - 1.0)
    };
    return poles(coef, a, g);
  endfunction

  function automatic coef_t draw_coef(profile_e kind, bit dc);
    coef_t coef;
    coef = identity(dc);
    if (kind != PROFILE_IDENTITY) begin
      coef = draw_matrix(coef, kind);
      coef = draw_taps(coef, kind, 1'b0);
      coef = draw_taps(coef, kind, 1'b1);
      coef = draw_iir(coef, kind);
    end
    return coef;
  endfunction

  // Mid-stream updates redraw one group, as a host write would.
  function automatic coef_t change_coef(coef_t coef, profile_e kind);
    int group;
    group = $urandom_range(3);
    case (group)
      0: return draw_matrix(coef, kind);
      1: return draw_taps(coef, kind, 1'b0);
      2: return draw_taps(coef, kind, 1'b1);
      default: return draw_iir(coef, kind);
    endcase
  endfunction

  task automatic apply_coef(coef_t coef);
    dc_mode    = coef.dc_mode;
    qmc_matrix = matrix_port(coef);
    qmc_offset = offset_port(coef);
    fir_taps_i = taps_port(coef.fir_i);
    fir_taps_q = taps_port(coef.fir_q);
    iir_d      = decay_port(coef.iir_d);
    iir_b      = gain_port(coef.iir_b);
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Inputs for cycle c are driven at its falling edge and recorded there. A
  // reset in cycle r clears every word captured up to the end of r.
  task automatic drive(bit zero, bit in_reset, bit may_change);
    @(negedge clk);
    rst_n = !in_reset;
    latest_reset[cycle] = in_reset ? cycle : latest_reset[cycle-1];
    if (mask_run > 0) begin
      mask_run--;
      zero = 1'b1;
    end else if (!zero && $urandom_range(999) < (held ? HeldMaskPerMille : MaskPerMille)) begin
      mask_run = $urandom_range(MaxMaskRun - 1);
      zero     = 1'b1;
    end
    if (held && hold_left == 0) begin
      held_i    = draw_sample();
      held_q    = draw_sample();
      hold_left = $urandom_range(MaxHold, 1);
    end
    hold_left = (hold_left > 0) ? hold_left - 1 : 0;
    for (int lane = 0; lane < Lanes; lane++) begin
      stage9.i[lane] = held ? held_i : draw_sample();
      stage9.q[lane] = held ? held_q : draw_sample();
      in_i[cycle][lane] = longint'($signed(stage9.i[lane]));
      in_q[cycle][lane] = longint'($signed(stage9.q[lane]));
    end
    stage9.zero      = zero;
    stage9.clear     = zero;
    word_zero[cycle] = zero;

    coef_at[cycle]   = (pending_set >= 0) ? pending_set : coef_at[cycle-1];
    pending_set      = -1;
    if (may_change && profile != PROFILE_IDENTITY && $urandom_range(999) < ChangePerMille) begin
      coef_sets.push_back(change_coef(coef_sets[coef_at[cycle]], profile));
      coef_at[cycle] = coef_sets.size() - 1;
      changes++;
    end
    apply_coef(coef_sets[coef_at[cycle]]);
  endtask

  function automatic logic [SampleWidth-1:0] draw_sample();
    if ($urandom_range(99) < ExtremePercent) begin
      int pick;
      pick = $urandom_range(3);
      case (pick)
        0: return 16'h7fff;
        1: return 16'h8000;
        2: return 16'h8001;
        default: return 16'h0000;
      endcase
    end
    return SampleWidth'($urandom);
  endfunction

  // Every run starts with a masked gap, in which mode, skew and coefficients
  // change as they would on an idle channel. Held inputs stand for flat pulses
  // and DC levels, which drive the filters into their clamps.
  typedef struct {
    profile_e             kind;
    bit                   dc;
    logic [SkewWidth-1:0] skew;
    bit                   hold;
  } run_t;

  run_t runs[$];

  task automatic play(run_t run, bit last);
    int length;
    int tail;
    tail   = GapCycles + DataCycles;
    length = tail + (last ? MidResetCycles + DataCycles + GapCycles : 0);
    for (int step = 0; step < length; step++) begin
      bit zero;
      bit in_reset;
      if (step == GapCycles / 2) begin
        profile = run.kind;
        coef_sets.push_back(draw_coef(run.kind, run.dc));
        pending_set = coef_sets.size() - 1;
      end
      if (step == GapCycles) begin
        skew      = run.skew;
        held      = run.hold;
        hold_left = 0;
      end
      if (step == tail) begin
        held = 1'b0;
      end
      zero     = step < GapCycles || step >= tail + MidResetCycles + DataCycles;
      in_reset = step >= tail && step < tail + MidResetCycles;
      drive(zero, in_reset, step >= GapCycles && step < tail);
    end
  endtask

  initial begin
    cycle           = 0;
    errors          = 0;
    checked_samples = 0;
    masked_samples  = 0;
    clipped_samples = 0;
    fir_clamps      = 0;
    iir_clamps      = 0;
    changes         = 0;
    skew            = '0;
    mask_run        = 0;
    pending_set     = -1;
    held            = 1'b0;
    hold_left       = 0;
    profile         = PROFILE_IDENTITY;
    coef_sets.push_back(identity(1'b0));
    for (int index = 0; index < MaxCycles; index++) begin
      latest_reset[index] = 0;
      word_zero[index]    = 1'b1;
      coef_at[index]      = 0;
    end
    apply_coef(coef_sets[0]);

    repeat (ResetCycles) drive(1'b1, 1'b1, 1'b0);

    for (int index = 0; index < FixedSkews; index++) begin
      runs.push_back('{PROFILE_IDENTITY, 1'b0, SkewWidth'(FixedSkew[index]), 1'b0});
    end
    for (int index = 0; index < RandomRuns; index++) begin
      profile_e kind;
      bit dc;
      kind = profile_e'(index % 3);
      dc   = (index % 2 == 1);
      runs.push_back('{kind, dc, SkewWidth'($urandom_range(255)),
                     (kind == PROFILE_WIDE && dc) || ($urandom_range(1) == 1)});
    end

    // The last run ends with a reset while live samples sit in the ring and
    // the filters, and none of them may reach the DAC.
    runs.push_back('{PROFILE_MILD, 1'b1, SkewWidth'(255), 1'b1});

    foreach (runs[index]) begin
      play(runs[index], index == runs.size() - 1);
    end

    if (checked_samples < MinCheckedSamples || clipped_samples < MinClippedSamples ||
        masked_samples < MinMaskedSamples || fir_clamps < MinFirClamps ||
        iir_clamps < MinIirClamps || changes < MinChanges) begin
      $display(
          "FAIL kq_cond_tb: too little coverage (%0d checked, %0d clipped, %0d masked, %0d FIR clamps, %0d IIR clamps, %0d changes)",
          checked_samples, clipped_samples, masked_samples, fir_clamps, iir_clamps, changes);
      errors++;
    end

    if (errors == 0) begin
      $display(
          "PASS kq_cond_tb (%0d cycles, %0d samples checked, %0d clipped, %0d masked, %0d FIR clamps, %0d IIR clamps, %0d changes)",
          cycle, checked_samples, clipped_samples, masked_samples, fir_clamps, iir_clamps, changes);
      $finish;
    end else begin
      $display("FAIL kq_cond_tb: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
