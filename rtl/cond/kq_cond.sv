// =============================================================================
// kq_cond.sv : output conditioning, skew and DAC registers
// =============================================================================

module kq_cond
  import kq_pkg::*;
#(
    localparam int ClipCountWidth = $clog2(Lanes + 1),
    localparam int CoefWidth      = 16,
    localparam int FirTaps        = 16,
    localparam int IirDecayWidth  = ChIirDecayWidth,
    localparam int IirGainWidth   = ChIirGainWidth,
    localparam int IirSections    = 2
) (
    input  logic                                                                  clk,
    input  logic                                                                  rst_n,
           kq_iq_if.sink                                                          in,
    input  logic                                                                  dc_mode,
    input  logic         [     SkewWidth-1:0]                                     skew,
    input  logic         [               3:0][  CoefWidth-1:0]                    qmc_matrix,
    input  logic         [               1:0][SampleWidth-1:0]                    qmc_offset,
    input  logic         [       FirTaps-1:0][  CoefWidth-1:0]                    fir_taps_i,
    input  logic         [       FirTaps-1:0][  CoefWidth-1:0]                    fir_taps_q,
    input  logic         [   IirSections-1:0][      Lanes-1:0][IirDecayWidth-1:0] iir_d,
    input  logic         [   IirSections-1:0][      Lanes-1:0][ IirGainWidth-1:0] iir_b,
    output logic         [         Lanes-1:0][SampleWidth-1:0]                    dac_i,
    output logic         [         Lanes-1:0][SampleWidth-1:0]                    dac_q,
    output logic         [ClipCountWidth-1:0]                                     clip_i_count,
    output logic         [ClipCountWidth-1:0]                                     clip_q_count
);

  // ===========================================================================
  // Widths and stages
  // ===========================================================================

  localparam int X1Width = SampleWidth + 3;
  localparam int X2Width = SampleWidth + 4;
  localparam int StateWidth = 56;
  localparam int StateFrac = 32;
  localparam int MergeWidth = StateWidth + 2;
  localparam int X3Width = MergeWidth - StateFrac;

  localparam int FirstStage = 10;
  localparam int FirStage = 11;
  localparam int IirStage = 14;
  localparam int SumStage = 16;
  localparam int RingStage = 17;

  localparam logic signed [SampleWidth-1:0] SampleMax = {1'b0, {(SampleWidth - 1) {1'b1}}};
  localparam logic signed [SampleWidth-1:0] SampleMin = {1'b1, {(SampleWidth - 1) {1'b0}}};

  localparam logic signed [MergeWidth-1:0] MergeHalf = MergeWidth'(1) <<< (StateFrac - 1);

  typedef logic signed [X3Width-1:0] x3_t;
  typedef logic signed [MergeWidth-1:0] merge_t;

  logic pipe_zero[FirstStage:RingStage];

  logic [Lanes-1:0][X1Width-1:0] x1_i;
  logic [Lanes-1:0][X1Width-1:0] x1_q;
  logic [Lanes-1:0][X2Width-1:0] x2_i;
  logic [Lanes-1:0][X2Width-1:0] x2_q;

  logic [IirDecayWidth-1:0] coef_d[IirSections][Lanes];
  logic signed [IirGainWidth-1:0] coef_b[IirSections][Lanes];
  logic [Lanes-1:0][X2Width-1:0] iir_x;
  logic [Lanes-1:0][StateWidth-1:0] section_1;
  logic [Lanes-1:0][StateWidth-1:0] section_2;
  logic [Lanes-1:0][X2Width-1:0] delayed_q[IirStage+1:SumStage];

  merge_t merged[Lanes];
  x3_t x3_i[Lanes];
  x3_t x3_q[Lanes];
  logic [Lanes-1:0][SampleWidth-1:0] saturated_i;
  logic [Lanes-1:0][SampleWidth-1:0] saturated_q;
  logic [Lanes-1:0] clipped_i;
  logic [Lanes-1:0] clipped_q;
  logic [Lanes-1:0][SampleWidth-1:0] ring_i;
  logic [Lanes-1:0][SampleWidth-1:0] ring_q;

  logic [Lanes-1:0][SampleWidth-1:0] rotated_i;
  logic [Lanes-1:0][SampleWidth-1:0] rotated_q;
  logic [Lanes-1:0] rotated_zero;

  // The filters clear on the mask, which equals the clear bit of the bundle.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_clear;
  assign unused_clear = in.clear;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Mask pipeline
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = FirstStage; stage <= RingStage; stage++) begin
        pipe_zero[stage] <= 1'b1;
      end
    end else begin
      pipe_zero[FirstStage] <= in.zero;
      for (int stage = FirstStage + 1; stage <= RingStage; stage++) begin
        pipe_zero[stage] <= pipe_zero[stage-1];
      end
    end
  end

  // ===========================================================================
  // Stages 10 and 11: quadrature correction
  // ===========================================================================

  kq_qmc u_qmc (
      .clk    (clk),
      .dc_mode(dc_mode),
      .in_i   (in.i),
      .in_q   (in.q),
      .matrix (qmc_matrix),
      .offset (qmc_offset),
      .out_i  (x1_i),
      .out_q  (x1_q)
  );

  // ===========================================================================
  // Stages 12 to 14: FIR
  // ===========================================================================

  kq_fir u_fir (
      .clk   (clk),
      .rst_n (rst_n),
      .zero  (pipe_zero[FirStage]),
      .in_i  (x1_i),
      .in_q  (x1_q),
      .taps_i(fir_taps_i),
      .taps_q(fir_taps_q),
      .out_i (x2_i),
      .out_q (x2_q)
  );

  // ===========================================================================
  // Stages 15 and 16: IIR on I, plain delay on Q
  // ===========================================================================

  always_comb begin
    for (int section = 0; section < IirSections; section++) begin
      for (int term = 0; term < Lanes; term++) begin
        coef_d[section][term] = iir_d[section][term];
        coef_b[section][term] = $signed(iir_b[section][term]);
      end
    end
  end

  kq_iir u_iir (
      .clk      (clk),
      .rst_n    (rst_n),
      .dc_mode  (dc_mode),
      .zero     (pipe_zero[IirStage]),
      .x_i      (x2_i),
      .coef_d   (coef_d),
      .coef_b   (coef_b),
      .x_delayed(iir_x),
      .section_1(section_1),
      .section_2(section_2)
  );

  always_ff @(posedge clk) begin
    delayed_q[IirStage+1] <= x2_q;
    delayed_q[SumStage]   <= delayed_q[IirStage+1];
  end

  // ===========================================================================
  // Stage 17: merged sum, saturation, clip count
  // ===========================================================================

  // The ring holds 16-bit samples, so the clamp is placed ahead of the ring
  // write. A clamp commutes with the delay, and the DAC sees the same values.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      merged[lane] = (merge_t'($signed(iir_x[lane])) <<< StateFrac) +
          merge_t'($signed(section_1[lane])) + merge_t'($signed(section_2[lane])) + MergeHalf;
      x3_i[lane] = merged[lane][MergeWidth-1:StateFrac];
      x3_q[lane] = x3_t'($signed(delayed_q[SumStage][lane]));
      {clipped_i[lane], saturated_i[lane]} = saturate(x3_i[lane]);
      {clipped_q[lane], saturated_q[lane]} = saturate(x3_q[lane]);
    end
  end

  function automatic logic [SampleWidth:0] saturate(x3_t value);
    logic sign;
    logic fits;
    sign = value[X3Width-1];
    fits = (value[X3Width-1:SampleWidth-1] == {(X3Width - SampleWidth + 1) {sign}});
    if (fits) begin
      return {1'b0, value[SampleWidth-1:0]};
    end
    return {1'b1, sign ? SampleMin : SampleMax};
  endfunction

  always_ff @(posedge clk) begin
    ring_i <= saturated_i;
    ring_q <= saturated_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || pipe_zero[SumStage]) begin
      clip_i_count <= '0;
      clip_q_count <= '0;
    end else begin
      clip_i_count <= count_lanes(clipped_i);
      clip_q_count <= count_lanes(clipped_q);
    end
  end

  function automatic logic [ClipCountWidth-1:0] count_lanes(logic [Lanes-1:0] flags);
    logic [ClipCountWidth-1:0] total;
    total = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      total = total + ClipCountWidth'(flags[lane]);
    end
    return total;
  endfunction

  // ===========================================================================
  // Stages 17 and 18: skew ring, lane rotate, exact zero
  // ===========================================================================

  kq_skew u_skew (
      .clk     (clk),
      .rst_n   (rst_n),
      .skew    (skew),
      .in_i    (ring_i),
      .in_q    (ring_q),
      .in_zero (pipe_zero[RingStage]),
      .out_i   (rotated_i),
      .out_q   (rotated_q),
      .out_zero(rotated_zero)
  );

  // ===========================================================================
  // Stage 19: DAC registers
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dac_i <= '0;
      dac_q <= '0;
    end else begin
      for (int lane = 0; lane < Lanes; lane++) begin
        dac_i[lane] <= rotated_zero[lane] ? '0 : rotated_i[lane];
        dac_q[lane] <= rotated_zero[lane] ? '0 : rotated_q[lane];
      end
    end
  end

endmodule
