// =============================================================================
// kq_cond.sv : output conditioning, skew and DAC registers
// =============================================================================

module kq_cond
  import kq_pkg::*;
#(
    localparam int ClipCountWidth = $clog2(Lanes + 1)
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
           kq_iq_if.sink                                       in,
    input  logic         [     SkewWidth-1:0]                  skew,
    output logic         [         Lanes-1:0][SampleWidth-1:0] dac_i,
    output logic         [         Lanes-1:0][SampleWidth-1:0] dac_q,
    output logic         [ClipCountWidth-1:0]                  clip_i_count,
    output logic         [ClipCountWidth-1:0]                  clip_q_count
);

  // Four guard bits leave room for the matrix, FIR and IIR gains ahead of the
  // final saturation.
  localparam int CondWidth = SampleWidth + 4;
  localparam int FirstStage = 10;
  localparam int LastStage = 16;

  localparam logic [SampleWidth-1:0] SampleMax = {1'b0, {(SampleWidth - 1) {1'b1}}};
  localparam logic [SampleWidth-1:0] SampleMin = {1'b1, {(SampleWidth - 1) {1'b0}}};

  typedef logic signed [CondWidth-1:0] cond_t;

  cond_t pipe_i[FirstStage:LastStage][Lanes];
  cond_t pipe_q[FirstStage:LastStage][Lanes];
  logic pipe_zero[FirstStage:LastStage];

  logic [Lanes-1:0][SampleWidth-1:0] saturated_i;
  logic [Lanes-1:0][SampleWidth-1:0] saturated_q;
  logic [Lanes-1:0] clipped_i;
  logic [Lanes-1:0] clipped_q;

  logic [Lanes-1:0][SampleWidth-1:0] rotated_i;
  logic [Lanes-1:0][SampleWidth-1:0] rotated_q;
  logic [Lanes-1:0] rotated_zero;

  logic [Lanes-1:0][SampleWidth-1:0] out_i;
  logic [Lanes-1:0][SampleWidth-1:0] out_q;

  // The filter clear has no user until the matrix, FIR and IIR are built.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_clear;
  assign unused_clear = in.clear;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Stages 10 to 16: matrix, FIR and IIR slots
  // ===========================================================================

  // The filters are not built, so these stages carry the sign-extended samples.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      pipe_i[FirstStage][lane] <= cond_t'($signed(in.i[lane]));
      pipe_q[FirstStage][lane] <= cond_t'($signed(in.q[lane]));
    end
    for (int stage = FirstStage + 1; stage <= LastStage; stage++) begin
      pipe_i[stage] <= pipe_i[stage-1];
      pipe_q[stage] <= pipe_q[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = FirstStage; stage <= LastStage; stage++) begin
        pipe_zero[stage] <= 1'b1;
      end
    end else begin
      pipe_zero[FirstStage] <= in.zero;
      for (int stage = FirstStage + 1; stage <= LastStage; stage++) begin
        pipe_zero[stage] <= pipe_zero[stage-1];
      end
    end
  end

  // ===========================================================================
  // Saturation
  // ===========================================================================

  // The ring holds 16-bit samples, so the clamp is placed ahead of the ring
  // write. A clamp commutes with the delay, and the DAC sees the same values.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      {clipped_i[lane], saturated_i[lane]} = saturate(pipe_i[LastStage][lane]);
      {clipped_q[lane], saturated_q[lane]} = saturate(pipe_q[LastStage][lane]);
    end
  end

  function automatic logic [SampleWidth:0] saturate(cond_t value);
    logic sign;
    logic fits;
    sign = value[CondWidth-1];
    fits = (value[CondWidth-1:SampleWidth-1] == {(CondWidth - SampleWidth + 1) {sign}});
    if (fits) begin
      return {1'b0, value[SampleWidth-1:0]};
    end
    return {1'b1, sign ? SampleMin : SampleMax};
  endfunction

  // Clip counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clip_i_count <= '0;
      clip_q_count <= '0;
    end else if (pipe_zero[LastStage]) begin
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
      .in_i    (saturated_i),
      .in_q    (saturated_q),
      .in_zero (pipe_zero[LastStage]),
      .out_i   (rotated_i),
      .out_q   (rotated_q),
      .out_zero(rotated_zero)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_i <= '0;
      out_q <= '0;
    end else begin
      for (int lane = 0; lane < Lanes; lane++) begin
        out_i[lane] <= rotated_zero[lane] ? '0 : rotated_i[lane];
        out_q[lane] <= rotated_zero[lane] ? '0 : rotated_q[lane];
      end
    end
  end

  // ===========================================================================
  // Stage 19: DAC registers
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dac_i <= '0;
      dac_q <= '0;
    end else begin
      dac_i <= out_i;
      dac_q <= out_q;
    end
  end

endmodule
