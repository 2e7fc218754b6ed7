// =============================================================================
// kq_integrator.sv : saturating window sum of weighted samples
// =============================================================================

module kq_integrator
  import kq_pkg::*;
  import kq_ro_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // stage 2
    input logic                 valid,
    input logic                 first,
    input part_t [AdcLanes-1:0] part,
    input logic  [AdcLanes-1:0] round,

    // stage 3
    output logic signed [SumWidth-1:0] sum,
    output logic                       saturated
);

  localparam int AccWidth = SumWidth + 2;
  localparam logic signed [AccWidth-1:0] SumMax = AccWidth'({1'b0, {(SumWidth - 1) {1'b1}}});
  localparam logic signed [AccWidth-1:0] SumMin = -SumMax - 1'b1;

  // ===========================================================================
  // Per-sample saturation, two samples per cycle
  // ===========================================================================

  // Each sample saturates on its own, as if added one after the other. The
  // sum after sample 0 and the sum after both are formed side by side, and
  // when sample 0 already clamps, the bound plus sample 1 is taken instead.
  // Both rounding bits ride as carries, so every path holds one carry chain.
  logic signed [AccWidth-1:0] start;
  logic signed [AccWidth-1:0] part_0;
  logic signed [AccWidth-1:0] part_1;
  logic signed [AccWidth-1:0] after_first;
  logic signed [AccWidth-1:0] after_both;
  logic signed [AccWidth-1:0] max_then_second;
  logic signed [AccWidth-1:0] min_then_second;
  logic signed [SumWidth-1:0] next_sum;
  logic                       next_saturated;

  assign start           = first ? '0 : AccWidth'(sum);
  assign part_0          = AccWidth'(part[0]);
  assign part_1          = AccWidth'(part[1]);
  assign after_first     = start + part_0 + AccWidth'(round[0]);
  assign after_both      = start + part_0 + part_1 + AccWidth'(round[0]) + AccWidth'(round[1]);
  assign max_then_second = SumMax + part_1 + AccWidth'(round[1]);
  assign min_then_second = SumMin + part_1 + AccWidth'(round[1]);

  always_comb begin
    next_saturated = 1'b1;
    if (after_first > SumMax) begin
      next_sum = SumWidth'((max_then_second > SumMax) ? SumMax : max_then_second);
    end else if (after_first < SumMin) begin
      next_sum = SumWidth'((min_then_second < SumMin) ? SumMin : min_then_second);
    end else if (after_both > SumMax) begin
      next_sum = SumWidth'(SumMax);
    end else if (after_both < SumMin) begin
      next_sum = SumWidth'(SumMin);
    end else begin
      next_sum       = SumWidth'(after_both);
      next_saturated = 1'b0;
    end
  end

  // ===========================================================================
  // Stage 3
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum       <= '0;
      saturated <= 1'b0;
    end else if (valid) begin
      sum       <= next_sum;
      saturated <= (saturated && !first) || next_saturated;
    end
  end

endmodule
