// =============================================================================
// kq_cond_chk.sv : bound assertions for kq_cond
// =============================================================================

module kq_cond_chk
  import kq_pkg::*;
#(
    localparam int ClipCountWidth = $clog2(Lanes + 1),
    localparam int X1Width        = SampleWidth + 3
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       in_zero,
    input logic                                       dc_mode,
    input logic [         Lanes-1:0][    X1Width-1:0] x1_q,
    input logic [     SkewWidth-1:0]                  skew,
    input logic [         Lanes-1:0]                  rotated_zero,
    input logic [         Lanes-1:0][SampleWidth-1:0] dac_i,
    input logic [         Lanes-1:0][SampleWidth-1:0] dac_q,
    input logic [ClipCountWidth-1:0]                  clip_i_count,
    input logic [ClipCountWidth-1:0]                  clip_q_count
);

  // Cycles from the stage 9 input to the rotate, the clip count and the DAC
  localparam int RotateDelay = 9;
  localparam int ClipDelay = 8;
  localparam int DacDelay = 10;
  localparam int LaneShiftWidth = $clog2(Lanes);
  localparam int MaxWordShift = (1 << (SkewWidth - LaneShiftWidth)) - 1;
  localparam int HistoryDepth = DacDelay + MaxWordShift + 1;
  localparam int SettleCycles = 3;

  // Mask of the stage 9 input, one entry per cycle, newest first
  logic [HistoryDepth-1:0] history;
  logic [Lanes-1:0] rotate_expect;
  logic [Lanes-1:0] dac_expect;

  logic [SkewWidth-1:0] skew_last;
  logic [$clog2(SettleCycles+1)-1:0] steady;
  logic settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history <= '1;
    end else begin
      history <= {history[HistoryDepth-2:0], in_zero};
    end
  end

  // ===========================================================================
  // Reference lane masks
  // ===========================================================================

  always_comb begin
    int word_shift;
    int lane_shift;
    int delay;
    word_shift = int'(skew) / Lanes;
    lane_shift = int'(skew) % Lanes;
    for (int lane = 0; lane < Lanes; lane++) begin
      delay               = word_shift + ((lane < lane_shift) ? 1 : 0);
      rotate_expect[lane] = history[RotateDelay+delay-1];
      dac_expect[lane]    = history[DacDelay+delay-1];
    end
  end

  // The DAC reflects the skew of four cycles back, so the reference is used
  // only once the skew has held that long.
  always_ff @(posedge clk) begin
    skew_last <= skew;
    if (!rst_n || skew != skew_last) begin
      steady <= '0;
    end else if (int'(steady) != SettleCycles) begin
      steady <= steady + 1'b1;
    end
  end

  assign settled = (skew == skew_last) && (int'(steady) == SettleCycles);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Mask through the skew
  // ===========================================================================

  a_mask_travels :
  assert property (settled |-> rotated_zero == rotate_expect)
  else
    $error("kq_cond_chk: lane mask %b, expected %b at skew %0d", rotated_zero, rotate_expect, skew);

  // ===========================================================================
  // Exact zero
  // ===========================================================================

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    a_masked_zero :
    assert property (settled && dac_expect[lane] |-> dac_i[lane] == '0 && dac_q[lane] == '0)
    else $error("kq_cond_chk: masked lane %0d not zero at the DAC", lane);
  end

  a_reset_zero :
  assert property (disable iff (1'b0) !rst_n |=> dac_i == '0 && dac_q == '0)
  else $error("kq_cond_chk: DAC not zero after reset");

  // ===========================================================================
  // DC mode
  // ===========================================================================

  a_dc_q_zero :
  assert property (dc_mode && $past(dc_mode) && $past(dc_mode, 2) |-> x1_q == '0)
  else $error("kq_cond_chk: Q sample %h after the matrix in DC mode", x1_q);

  // ===========================================================================
  // Clip counts
  // ===========================================================================

  a_clip_range :
  assert property (int'(clip_i_count) <= Lanes && int'(clip_q_count) <= Lanes)
  else $error("kq_cond_chk: clip counts %0d and %0d above %0d", clip_i_count, clip_q_count, Lanes);

  a_clip_masked :
  assert property (history[ClipDelay-1] |-> clip_i_count == '0 && clip_q_count == '0)
  else $error("kq_cond_chk: clip counted on a masked word");

endmodule

bind kq_cond kq_cond_chk u_kq_cond_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_zero     (in.zero),
    .dc_mode     (dc_mode),
    .x1_q        (x1_q),
    .skew        (skew),
    .rotated_zero(rotated_zero),
    .dac_i       (dac_i),
    .dac_q       (dac_q),
    .clip_i_count(clip_i_count),
    .clip_q_count(clip_q_count)
);
