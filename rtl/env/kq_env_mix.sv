// =============================================================================
// kq_env_mix.sv : slew limiter, amplitude scaling and mixing
// =============================================================================

module kq_env_mix
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                           active,
    input logic                                           live_s4,
    input logic signed [ AmpWidth-1:0]                    amp,
    input logic                                           dc_mode,
    input logic        [SlewWidth-1:0]                    slew,
    input logic        [    Lanes-1:0][EnvScaleWidth-1:0] envelope,
    input logic signed [    Lanes-1:0][  SincosWidth-1:0] cosine,
    input logic signed [    Lanes-1:0][  SincosWidth-1:0] sine,

    output logic [Lanes-1:0][SampleWidth-1:0] out_i,
    output logic [Lanes-1:0][SampleWidth-1:0] out_q,
    output logic                              zero
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int ScaleWidth = AmpWidth + EnvScaleWidth;
  localparam int MixWidth = SampleWidth + SincosWidth;
  localparam int SpanWidth = SlewWidth + 2;
  localparam int LevelWidth = SpanWidth + 2;

  localparam int ScaleShift = 15;
  localparam int MixShift = 17;

  // ===========================================================================
  // Arithmetic helpers
  // ===========================================================================

  function automatic logic signed [SampleWidth-1:0] saturate(
      input logic signed [ScaleWidth:0] value);
    if (value > (ScaleWidth + 1)'(32767)) begin
      return 16'sh7fff;
    end else if (value < -(ScaleWidth + 1)'(32768)) begin
      return 16'sh8000;
    end
    return value[SampleWidth-1:0];
  endfunction

  // ===========================================================================
  // Control pipeline
  // ===========================================================================

  logic [9:1] mask_pipe;
  logic signed [AmpWidth-1:0] amp_pipe[1:5];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_pipe <= '1;
    end else begin
      mask_pipe <= {mask_pipe[8:1], !active};
    end
  end

  always_ff @(posedge clk) begin
    amp_pipe[1] <= amp;
    for (int stage = 2; stage <= 5; stage++) begin
      amp_pipe[stage] <= amp_pipe[stage-1];
    end
  end

  // ===========================================================================
  // Envelope input
  // ===========================================================================

  // Each lane is copied into a signed array, because a lane selected from the packed port
  // reads as unsigned and would not be sign-extended in the product.
  logic signed [EnvScaleWidth-1:0] envelope_s5[Lanes];

  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      envelope_s5[k] = envelope[k];
    end
  end

  // ===========================================================================
  // Stage 5: DC levels
  // ===========================================================================

  logic        [ SpanWidth-1:0] span_q       [Lanes];
  logic                         no_limit_q;
  logic signed [  AmpWidth-1:0] level_s5     [Lanes];
  logic signed [LevelWidth-1:0] held;
  logic signed [LevelWidth-1:0] target;
  logic signed [LevelWidth-1:0] floor_level  [Lanes];
  logic signed [LevelWidth-1:0] ceiling_level[Lanes];
  logic signed [LevelWidth-1:0] limited      [Lanes];

  // The slew register only changes while the channel is idle, so it is sampled freely.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      no_limit_q <= 1'b1;
      for (int k = 0; k < Lanes; k++) begin
        span_q[k] <= '0;
      end
    end else begin
      no_limit_q <= (slew == '0);
      for (int k = 0; k < Lanes; k++) begin
        span_q[k] <= SpanWidth'(k + 1) * SpanWidth'(slew);
      end
    end
  end

  // Lane 3 closes the loop: its level is the held level y of the next cycle.
  assign held   = LevelWidth'(level_s5[Lanes-1]);
  assign target = LevelWidth'(amp_pipe[4]);

  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      floor_level[k]   = held - LevelWidth'(span_q[k]);
      ceiling_level[k] = held + LevelWidth'(span_q[k]);
      if (target < floor_level[k]) begin
        limited[k] = floor_level[k];
      end else if (target > ceiling_level[k]) begin
        limited[k] = ceiling_level[k];
      end else begin
        limited[k] = target;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < Lanes; k++) begin
      if (!rst_n || !live_s4) begin
        level_s5[k] <= '0;
      end else if (no_limit_q) begin
        level_s5[k] <= amp_pipe[4];
      end else begin
        level_s5[k] <= limited[k][AmpWidth-1:0];
      end
    end
  end

  // ===========================================================================
  // Stage 6: amplitude products
  // ===========================================================================

  logic signed [ScaleWidth-1:0]                  product_s6[Lanes];
  logic signed [     Lanes-1:0][SincosWidth-1:0] cos_s6;
  logic signed [     Lanes-1:0][SincosWidth-1:0] sin_s6;

  always_ff @(posedge clk) begin
    for (int k = 0; k < Lanes; k++) begin
      product_s6[k] <= ScaleWidth'(dc_mode ? level_s5[k] : amp_pipe[5]) *
          ScaleWidth'(envelope_s5[k]);
    end
    cos_s6 <= cosine;
    sin_s6 <= sine;
  end

  // ===========================================================================
  // Stage 7: scaled amplitude m
  // ===========================================================================

  // In DC mode m is already the I sample, so stages 8 and 9 only delay it.
  logic signed [SampleWidth-1:0]                  scaled_s7[Lanes];
  logic signed [      Lanes-1:0][SincosWidth-1:0] cos_s7;
  logic signed [      Lanes-1:0][SincosWidth-1:0] sin_s7;

  always_ff @(posedge clk) begin
    for (int k = 0; k < Lanes; k++) begin
      scaled_s7[k] <= saturate(((ScaleWidth + 1)'(product_s6[k]) +
                                (ScaleWidth + 1)'(1 << (ScaleShift - 1))) >>> ScaleShift);
    end
    cos_s7 <= cos_s6;
    sin_s7 <= sin_s6;
  end

  // ===========================================================================
  // Stage 8: mixing products
  // ===========================================================================

  logic signed [   MixWidth-1:0] mix_i_s8 [Lanes];
  logic signed [   MixWidth-1:0] mix_q_s8 [Lanes];
  logic signed [SampleWidth-1:0] scaled_s8[Lanes];

  always_ff @(posedge clk) begin
    for (int k = 0; k < Lanes; k++) begin
      mix_i_s8[k]  <= MixWidth'(scaled_s7[k]) * MixWidth'($signed(cos_s7[k]));
      mix_q_s8[k]  <= MixWidth'(scaled_s7[k]) * MixWidth'($signed(sin_s7[k]));
      scaled_s8[k] <= scaled_s7[k];
    end
  end

  // ===========================================================================
  // Stage 9: rounded I and Q
  // ===========================================================================

  logic signed [SampleWidth-1:0] i_s9[Lanes];
  logic signed [SampleWidth-1:0] q_s9[Lanes];

  always_ff @(posedge clk) begin
    for (int k = 0; k < Lanes; k++) begin
      if (!rst_n || mask_pipe[8]) begin
        i_s9[k] <= '0;
        q_s9[k] <= '0;
      end else if (dc_mode) begin
        i_s9[k] <= scaled_s8[k];
        q_s9[k] <= '0;
      end else begin
        i_s9[k] <= saturate(
            (ScaleWidth + 1)'((mix_i_s8[k] + MixWidth'(1 << (MixShift - 1))) >>> MixShift)
        );
        q_s9[k] <= saturate(
            (ScaleWidth + 1)'((mix_q_s8[k] + MixWidth'(1 << (MixShift - 1))) >>> MixShift)
        );
      end
    end
  end

  for (genvar k = 0; k < Lanes; k++) begin : g_out
    assign out_i[k] = i_s9[k];
    assign out_q[k] = q_s9[k];
  end

  assign zero = mask_pipe[9];

endmodule
