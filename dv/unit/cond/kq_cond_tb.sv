// =============================================================================
// kq_cond_tb.sv : skew, exact-zero and clip test of kq_cond
// =============================================================================

module kq_cond_tb;
  import kq_pkg::*;

  localparam int ClipCountWidth = $clog2(Lanes + 1);
  localparam int CondWidth = SampleWidth + 4;

  // Stage 9 input to stage 19 output, and stage 9 to the stage 16 register
  localparam int InputToDac = 10;
  localparam int InputToLast = 7;
  localparam int LastStage = 16;

  localparam int FixedSkews = 6;
  localparam int FixedSkew[FixedSkews] = '{0, 1, 3, 4, 5, 255};
  localparam int RandomSkews = 10;
  localparam int ResetCycles = 4;
  localparam int GapCycles = 80;
  localparam int DataCycles = 500;
  localparam int MidResetCycles = 3;
  localparam int MaxCycles = 16384;
  localparam int WatchdogCycles = MaxCycles - 10;

  localparam int MaskStartPercent = 4;
  localparam int MaxMaskRun = 12;
  localparam int ExtremePercent = 10;
  localparam int InjectPercent = 6;
  localparam int MinCheckedSamples = 20000;
  localparam int MinClippedSamples = 200;
  localparam int MinMaskedSamples = 5000;

  logic clk;
  logic rst_n;
  int cycle;
  int errors;

  logic [Lanes-1:0][SampleWidth-1:0] dac_i;
  logic [Lanes-1:0][SampleWidth-1:0] dac_q;
  logic [ClipCountWidth-1:0] clip_i_count;
  logic [ClipCountWidth-1:0] clip_q_count;
  logic [SkewWidth-1:0] skew;

  kq_iq_if #(.Width(SampleWidth)) stage9 ();

  kq_cond u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in          (stage9),
      .skew        (skew),
      .dac_i       (dac_i),
      .dac_q       (dac_q),
      .clip_i_count(clip_i_count),
      .clip_q_count(clip_q_count)
  );

  // ===========================================================================
  // Reference
  // ===========================================================================

  // Every stage 9 word by input cycle, after any injection at stage 16
  logic [Lanes-1:0][SampleWidth-1:0] word_i[MaxCycles];
  logic [Lanes-1:0][SampleWidth-1:0] word_q[MaxCycles];
  bit word_zero[MaxCycles];
  int clip_i_expect[MaxCycles];
  int clip_q_expect[MaxCycles];
  int latest_reset[MaxCycles];
  int mask_run;

  int checked_samples;
  int masked_samples;
  int clipped_samples;

  function automatic logic [SampleWidth:0] saturate(logic signed [CondWidth-1:0] value);
    if (value > 32767) return {1'b1, 16'sd32767};
    if (value < -32768) return {1'b1, -16'sd32768};
    return {1'b0, value[SampleWidth-1:0]};
  endfunction

  // Output sample n is input sample n - skew, counted from lane 0 of the
  // input word that reaches the DAC InputToDac cycles later.
  function automatic void expect_lane(int dac_cycle, int lane, output logic [SampleWidth-1:0] i,
                                      output logic [SampleWidth-1:0] q, output bit masked);
    int sample;
    int word;
    sample = Lanes * (dac_cycle - InputToDac) + lane - int'(skew);
    word   = (sample < 0) ? -1 : sample / Lanes;
    masked = word <= latest_reset[dac_cycle-1] || word_zero[word];
    i      = masked ? '0 : word_i[word][sample%Lanes];
    q      = masked ? '0 : word_q[word][sample%Lanes];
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

        if (int'(clip_i_count) != clip_i_expect[cycle] ||
            int'(clip_q_count) != clip_q_expect[cycle]) begin
          $display("FAIL cycle %0d: clip counts %0d %0d, expected %0d %0d", cycle, clip_i_count,
                   clip_q_count, clip_i_expect[cycle], clip_q_expect[cycle]);
          errors++;
        end
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Inputs for cycle c are driven at its falling edge and recorded there. A
  // reset in cycle r clears every word captured up to the end of r.
  task automatic drive(bit zero, bit in_reset);
    @(negedge clk);
    rst_n = !in_reset;
    latest_reset[cycle] = in_reset ? cycle : latest_reset[cycle-1];
    if (mask_run > 0) begin
      mask_run--;
      zero = 1'b1;
    end else if (!zero && $urandom_range(99) < MaskStartPercent) begin
      mask_run = $urandom_range(MaxMaskRun - 1);
      zero     = 1'b1;
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      stage9.i[lane] = draw_sample();
      stage9.q[lane] = draw_sample();
    end
    stage9.zero            = zero;
    stage9.clear           = zero;
    word_i[cycle]          = stage9.i;
    word_q[cycle]          = stage9.q;
    word_zero[cycle]       = zero;
    clip_i_expect[cycle+1] = 0;
    clip_q_expect[cycle+1] = 0;
    if (!zero && !in_reset && $urandom_range(99) < InjectPercent) begin
      inject();
    end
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

  function automatic logic signed [CondWidth-1:0] draw_wide();
    int pick;
    pick = $urandom_range(7);
    case (pick)
      0: return 20'sd32767;
      1: return 20'sd32768;
      2: return -20'sd32768;
      3: return -20'sd32769;
      4: return {1'b0, {(CondWidth - 1) {1'b1}}};
      5: return {1'b1, {(CondWidth - 1) {1'b0}}};
      default: return CondWidth'($urandom);
    endcase
  endfunction

  // The filters are not built, so out-of-range values are written straight
  // into the stage 16 register to exercise the clamp and the clip counts.
  task automatic inject();
    int word;
    int clips_i;
    int clips_q;
    logic signed [CondWidth-1:0] value;
    logic [SampleWidth:0] limited;
    word    = cycle - InputToLast;
    clips_i = 0;
    clips_q = 0;
    for (int lane = 0; lane < Lanes; lane++) begin
      value = draw_wide();
      u_dut.pipe_i[LastStage][lane] = value;
      limited = saturate(value);
      word_i[word][lane] = limited[SampleWidth-1:0];
      clips_i += int'(limited[SampleWidth]);

      value = draw_wide();
      u_dut.pipe_q[LastStage][lane] = value;
      limited = saturate(value);
      word_q[word][lane] = limited[SampleWidth-1:0];
      clips_q += int'(limited[SampleWidth]);
    end
    if (!word_zero[word] && word > latest_reset[cycle]) begin
      clip_i_expect[cycle+1] = clips_i;
      clip_q_expect[cycle+1] = clips_q;
      clipped_samples += clips_i + clips_q;
    end
  endtask

  task automatic run_skew(logic [SkewWidth-1:0] value);
    repeat (GapCycles) drive(1'b1, 1'b0);
    skew = value;
    repeat (DataCycles) drive(1'b0, 1'b0);
  endtask

  initial begin
    cycle           = 0;
    errors          = 0;
    checked_samples = 0;
    masked_samples  = 0;
    clipped_samples = 0;
    skew            = '0;
    mask_run        = 0;
    for (int index = 0; index < MaxCycles; index++) begin
      latest_reset[index]  = 0;
      word_zero[index]     = 1'b1;
      clip_i_expect[index] = 0;
      clip_q_expect[index] = 0;
    end

    repeat (ResetCycles) drive(1'b1, 1'b1);

    for (int index = 0; index < FixedSkews; index++) begin
      run_skew(SkewWidth'(FixedSkew[index]));
    end
    for (int index = 0; index < RandomSkews; index++) begin
      run_skew(SkewWidth'($urandom_range(255)));
    end

    // Reset with live samples in the ring, which must never reach the DAC
    run_skew(SkewWidth'(255));
    repeat (MidResetCycles) drive(1'b0, 1'b1);
    repeat (DataCycles) drive(1'b0, 1'b0);
    repeat (GapCycles) drive(1'b1, 1'b0);

    if (checked_samples < MinCheckedSamples || clipped_samples < MinClippedSamples ||
        masked_samples < MinMaskedSamples) begin
      $display("FAIL kq_cond_tb: too little coverage (%0d checked, %0d clipped, %0d masked)",
               checked_samples, clipped_samples, masked_samples);
      errors++;
    end

    if (errors == 0) begin
      $display("PASS kq_cond_tb (%0d cycles, %0d samples checked, %0d clipped, %0d masked)", cycle,
               checked_samples, clipped_samples, masked_samples);
      $finish;
    end else begin
      $display("FAIL kq_cond_tb: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
