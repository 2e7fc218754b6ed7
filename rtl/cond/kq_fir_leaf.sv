// =============================================================================
// kq_fir_leaf.sv : one output phase of the predistortion FIR
// =============================================================================

module kq_fir_leaf #(
    parameter int InWidth   = 19,
    parameter int CoefWidth = 16,
    parameter int Taps      = 16,
    parameter int OutWidth  = 20
) (
    input  logic                               clk,
    input  logic [    Taps-1:0][  InWidth-1:0] samples,
    input  logic [    Taps-1:0][CoefWidth-1:0] taps,
    output logic [OutWidth-1:0]                out
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int FracWidth = CoefWidth - 2;
  localparam int GroupSize = 4;
  localparam int Groups = Taps / GroupSize;
  localparam int ProductWidth = InWidth + CoefWidth;
  localparam int PartialWidth = ProductWidth + $clog2(GroupSize);
  localparam int SumWidth = ProductWidth + $clog2(Taps);
  localparam int RoundedWidth = SumWidth - FracWidth;

  localparam logic signed [SumWidth-1:0] Half = SumWidth'(1) <<< (FracWidth - 1);
  localparam logic signed [OutWidth-1:0] OutMax = {1'b0, {(OutWidth - 1) {1'b1}}};
  localparam logic signed [OutWidth-1:0] OutMin = {1'b1, {(OutWidth - 1) {1'b0}}};

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [PartialWidth-1:0] partial_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  if (Taps % GroupSize != 0) begin : g_taps_check
    $error("kq_fir_leaf: %0d taps do not split into groups of %0d", Taps, GroupSize);
  end

  product_t product    [  Taps];
  partial_t group_total[Groups];
  partial_t partial    [Groups];
  sum_t     total;

  // ===========================================================================
  // Stage 12: products
  // ===========================================================================

  // samples[k] is x1[n - k] for the output sample n of this leaf.
  always_ff @(posedge clk) begin
    for (int k = 0; k < Taps; k++) begin
      product[k] <= product_t'($signed(samples[k])) * product_t'($signed(taps[k]));
    end
  end

  // ===========================================================================
  // Stage 13: partial sums
  // ===========================================================================

  always_comb begin
    for (int group = 0; group < Groups; group++) begin
      group_total[group] = '0;
      for (int member = 0; member < GroupSize; member++) begin
        group_total[group] += partial_t'(product[GroupSize*group+member]);
      end
    end
  end

  always_ff @(posedge clk) begin
    partial <= group_total;
  end

  // ===========================================================================
  // Stage 14: sum, rounding and saturation (x2)
  // ===========================================================================

  always_comb begin
    total = Half;
    for (int group = 0; group < Groups; group++) begin
      total += sum_t'(partial[group]);
    end
  end

  always_ff @(posedge clk) begin
    out <= saturate(RoundedWidth'(total >>> FracWidth));
  end

  function automatic logic [OutWidth-1:0] saturate(logic signed [RoundedWidth-1:0] value);
    logic sign;
    logic fits;
    sign = value[RoundedWidth-1];
    fits = (value[RoundedWidth-1:OutWidth-1] == {(RoundedWidth - OutWidth + 1) {sign}});
    if (fits) begin
      return value[OutWidth-1:0];
    end
    return sign ? OutMin : OutMax;
  endfunction

endmodule
