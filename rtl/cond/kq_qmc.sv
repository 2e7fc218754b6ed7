// =============================================================================
// kq_qmc.sv : quadrature-correction matrix with offsets
// =============================================================================

module kq_qmc
  import kq_pkg::*;
#(
    localparam int CoefWidth = 16,
    localparam int OutWidth  = SampleWidth + 3
) (
    input  logic                              clk,
    input  logic                              dc_mode,
    input  logic [Lanes-1:0][SampleWidth-1:0] in_i,
    input  logic [Lanes-1:0][SampleWidth-1:0] in_q,
    input  logic [      3:0][  CoefWidth-1:0] matrix,
    input  logic [      1:0][SampleWidth-1:0] offset,
    output logic [Lanes-1:0][   OutWidth-1:0] out_i,
    output logic [Lanes-1:0][   OutWidth-1:0] out_q
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int FracWidth = CoefWidth - 2;
  localparam int ProductWidth = SampleWidth + CoefWidth;
  localparam int TotalWidth = ProductWidth + 1;
  localparam int BiasWidth = SampleWidth + FracWidth;

  localparam logic [CoefWidth-1:0] Unity = CoefWidth'(1 << FracWidth);
  localparam logic [FracWidth-1:0] Half = FracWidth'(1 << (FracWidth - 1));

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [TotalWidth-1:0] total_t;

  logic     [CoefWidth-1:0] coef      [    4];
  product_t                 product_ii[Lanes];
  product_t                 product_iq[Lanes];
  product_t                 product_qi[Lanes];
  product_t                 product_qq[Lanes];
  logic     [BiasWidth-1:0] bias_i;
  logic     [BiasWidth-1:0] bias_q;

  // ===========================================================================
  // Stage 10: products
  // ===========================================================================

  // DC mode turns the matrix into I alone, with oQ dropped below.
  always_comb begin
    coef[0] = dc_mode ? Unity : matrix[0];
    coef[1] = dc_mode ? '0 : matrix[1];
    coef[2] = dc_mode ? '0 : matrix[2];
    coef[3] = dc_mode ? '0 : matrix[3];
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      product_ii[lane] <= multiply(in_i[lane], coef[0]);
      product_iq[lane] <= multiply(in_q[lane], coef[1]);
      product_qi[lane] <= multiply(in_i[lane], coef[2]);
      product_qq[lane] <= multiply(in_q[lane], coef[3]);
    end
  end

  function automatic product_t multiply(logic [SampleWidth-1:0] sample,
                                        logic [CoefWidth-1:0] factor);
    return product_t'($signed(sample)) * product_t'($signed(factor));
  endfunction

  // The offset is placed above the rounding bit, because
  // (x + o 2^14) >>> 14 = (x >>> 14) + o, so one adder does rounding and offset.
  always_ff @(posedge clk) begin
    bias_i <= {offset[0], Half};
    bias_q <= {dc_mode ? '0 : offset[1], Half};
  end

  // ===========================================================================
  // Stage 11: sums and offsets (x1)
  // ===========================================================================

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      out_i[lane] <= combine(product_ii[lane], product_iq[lane], bias_i);
      out_q[lane] <= combine(product_qi[lane], product_qq[lane], bias_q);
    end
  end

  function automatic logic [OutWidth-1:0] combine(product_t first, product_t second,
                                                  logic [BiasWidth-1:0] bias);
    total_t total;
    total = total_t'(first) + total_t'(second) + total_t'($signed(bias));
    return OutWidth'(total >>> FracWidth);
  endfunction

endmodule
