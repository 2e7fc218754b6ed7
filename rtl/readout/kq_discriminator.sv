// =============================================================================
// kq_discriminator.sv : rotation, shift and threshold of the sums
// =============================================================================

module kq_discriminator
  import kq_pkg::*;
  import kq_ro_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // stage 3, final sums of a window
    input logic                        enable,
    input logic signed [ SumWidth-1:0] sum_i,
    input logic signed [ SumWidth-1:0] sum_q,
    input logic signed [CoefWidth-1:0] cosine,
    input logic signed [  CoefWidth:0] minus_sine,

    // stages 4 to 6
    input logic        [ OutShiftWidth-1:0] out_shift,
    input logic signed [ThresholdWidth-1:0] threshold,

    // stage 7
    output logic outcome,
    output logic out_of_range
);

  // A sum splits into a signed top slice and two unsigned slices of 16 bits.
  localparam int SliceWidth = 16;
  localparam int Slices = SumWidth / SliceWidth;
  localparam int ProductWidth = SliceWidth + CoefWidth + 2;
  localparam int UWidth = SumWidth + CoefWidth + 3;
  localparam int BaseShift = 15;
  localparam int ValueWidth = 32;

  logic [6:4] stage_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[5:4], enable};
    end
  end

  // ===========================================================================
  // Stage 4: partial products
  // ===========================================================================

  logic signed [SliceWidth+1:0] slice_i[Slices];
  logic signed [SliceWidth+1:0] slice_q[Slices];
  logic signed [ProductWidth-1:0] product_i_q[Slices];
  logic signed [ProductWidth-1:0] product_q_q[Slices];

  for (genvar k = 0; k < Slices; k++) begin : g_slice
    if (k == Slices - 1) begin : g_top
      assign slice_i[k] = (SliceWidth + 2)'($signed(sum_i[k*SliceWidth+:SliceWidth]));
      assign slice_q[k] = (SliceWidth + 2)'($signed(sum_q[k*SliceWidth+:SliceWidth]));
    end else begin : g_lower
      assign slice_i[k] = {2'b00, sum_i[k*SliceWidth+:SliceWidth]};
      assign slice_q[k] = {2'b00, sum_q[k*SliceWidth+:SliceWidth]};
    end

    always_ff @(posedge clk) begin
      if (enable) begin
        product_i_q[k] <= ProductWidth'(slice_i[k]) * ProductWidth'(cosine);
        product_q_q[k] <= ProductWidth'(slice_q[k]) * ProductWidth'(minus_sine);
      end
    end
  end

  // ===========================================================================
  // Stage 5: rotation sum
  // ===========================================================================

  logic signed [UWidth-1:0] total;
  logic signed [UWidth-1:0] total_q;

  always_comb begin
    total = '0;
    for (int k = 0; k < Slices; k++) begin
      total = total + (UWidth'(product_i_q[k]) <<< (k * SliceWidth)) +
          (UWidth'(product_q_q[k]) <<< (k * SliceWidth));
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[4]) begin
      total_q <= total;
    end
  end

  // ===========================================================================
  // Stage 6: floor shift by 15 + g and range check
  // ===========================================================================

  logic signed [    UWidth-1:0] shifted;
  logic signed [ValueWidth-1:0] value_q;
  logic                         range_q;

  assign shifted = total_q >>> (BaseShift + int'(out_shift));

  always_ff @(posedge clk) begin
    if (stage_valid_q[5]) begin
      value_q <= shifted[ValueWidth-1:0];
      range_q <= (shifted[UWidth-1:ValueWidth-1] != '0) && (shifted[UWidth-1:ValueWidth-1] != '1);
    end
  end

  // ===========================================================================
  // Stage 7: threshold compare
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outcome      <= 1'b0;
      out_of_range <= 1'b0;
    end else if (stage_valid_q[6]) begin
      outcome      <= value_q >= threshold;
      out_of_range <= range_q;
    end
  end

endmodule
