// =============================================================================
// kq_sincos.sv : pipelined sine and cosine of a phase
// =============================================================================

module kq_sincos
  import kq_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  phase_t                        phase,
    output logic signed [SincosWidth-1:0] sine,
    output logic signed [SincosWidth-1:0] cosine
);

  localparam int IndexWidth = 8;
  localparam int ResidualWidth = 11;
  localparam int ValueWidth = SincosWidth - 1;
  localparam int SlopeWidth = 13;
  localparam int ProductWidth = SlopeWidth + 1 + ResidualWidth;
  localparam int RoundShift = 14;
  localparam int CorrectedWidth = SincosWidth + 1;

  localparam int QuadrantLsb = PhaseWidth - 2;
  localparam int IndexLsb = QuadrantLsb - IndexWidth;
  localparam int ResidualLsb = IndexLsb - ResidualWidth;

  localparam logic signed [CorrectedWidth-1:0] Peak = CorrectedWidth'((1 << ValueWidth) - 1);

  logic        [   IndexWidth-1:0] index;
  logic signed [ResidualWidth-1:0] residual;
  logic        [   ValueWidth-1:0] table_s;
  logic        [   ValueWidth-1:0] table_c;
  logic        [   SlopeWidth-1:0] table_sd;
  logic        [   SlopeWidth-1:0] table_cd;

  logic        [              1:0] read_quadrant;
  logic signed [ResidualWidth-1:0] read_residual;
  logic        [   ValueWidth-1:0] read_s;
  logic        [   ValueWidth-1:0] read_c;
  logic        [   SlopeWidth-1:0] read_sd;
  logic        [   SlopeWidth-1:0] read_cd;

  logic        [   ValueWidth-1:0] sine_value;
  logic        [   ValueWidth-1:0] cosine_value;
  logic        [   SlopeWidth-1:0] sine_slope;
  logic        [   SlopeWidth-1:0] cosine_slope;

  logic signed [  SincosWidth-1:0] sine_base;
  logic signed [  SincosWidth-1:0] cosine_base;
  logic signed [ ProductWidth-1:0] sine_product;
  logic signed [ ProductWidth-1:0] cosine_product;
  logic                            sine_subtract;
  logic                            cosine_subtract;

  // ===========================================================================
  // Stage 1: table read
  // ===========================================================================

  // Flipping the MSB of p[21:11] subtracts 1024, giving d in two's complement.
  assign index    = phase[QuadrantLsb-1:IndexLsb];
  assign residual = {~phase[IndexLsb-1], phase[IndexLsb-2:ResidualLsb]};

  kq_sincos_rom u_rom (
      .index(index),
      .s    (table_s),
      .c    (table_c),
      .sd   (table_sd),
      .cd   (table_cd)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_quadrant <= '0;
      read_residual <= '0;
      read_s        <= '0;
      read_c        <= '0;
      read_sd       <= '0;
      read_cd       <= '0;
    end else begin
      read_quadrant <= phase[PhaseWidth-1:QuadrantLsb];
      read_residual <= residual;
      read_s        <= table_s;
      read_c        <= table_c;
      read_sd       <= table_sd;
      read_cd       <= table_cd;
    end
  end

  // ===========================================================================
  // Stage 2: correction products
  // ===========================================================================

  // Odd quadrants swap the roles of the sine and cosine entries.
  assign sine_value   = read_quadrant[0] ? read_c : read_s;
  assign cosine_value = read_quadrant[0] ? read_s : read_c;
  assign sine_slope   = read_quadrant[0] ? read_sd : read_cd;
  assign cosine_slope = read_quadrant[0] ? read_cd : read_sd;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sine_base       <= '0;
      cosine_base     <= '0;
      sine_product    <= '0;
      cosine_product  <= '0;
      sine_subtract   <= 1'b0;
      cosine_subtract <= 1'b0;
    end else begin
      sine_base <= read_quadrant[1] ? -SincosWidth'(sine_value) : SincosWidth'(sine_value);
      cosine_base <= (read_quadrant[1] ^ read_quadrant[0]) ? -SincosWidth'(cosine_value) :
          SincosWidth'(cosine_value);
      sine_product <= $signed(ProductWidth'(sine_slope)) * ProductWidth'(read_residual);
      cosine_product <= $signed(ProductWidth'(cosine_slope)) * ProductWidth'(read_residual);
      sine_subtract <= read_quadrant[1] ^ read_quadrant[0];
      cosine_subtract <= ~read_quadrant[1];
    end
  end

  // ===========================================================================
  // Stage 3: rounding, clamp and quadrant sign
  // ===========================================================================

  // The table value already carries the quadrant sign, so the rounded correction is
  // added or subtracted in one adder. Subtraction inverts the shifted product
  // and uses the inverted rounding bit as carry in, which keeps rnd() exact.
  function automatic logic signed [SincosWidth-1:0] corrected(
      input logic signed [SincosWidth-1:0] value, input logic signed [ProductWidth-1:0] product,
      input logic subtract);
    logic signed [CorrectedWidth-1:0] correction;
    logic signed [CorrectedWidth-1:0] sum;
    correction = CorrectedWidth'($signed(product[ProductWidth-1:RoundShift]));
    sum = CorrectedWidth'(value) + (subtract ? ~correction : correction) +
        CorrectedWidth'(product[RoundShift-1] ^ subtract);
    if (sum > Peak) begin
      return SincosWidth'(Peak);
    end
    if (sum < -Peak) begin
      return SincosWidth'(-Peak);
    end
    return SincosWidth'(sum);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sine   <= '0;
      cosine <= '0;
    end else begin
      sine   <= corrected(sine_base, sine_product, sine_subtract);
      cosine <= corrected(cosine_base, cosine_product, cosine_subtract);
    end
  end

endmodule
