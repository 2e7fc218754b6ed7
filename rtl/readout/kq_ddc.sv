// =============================================================================
// kq_ddc.sv : complex reference and weighted samples
// =============================================================================

module kq_ddc
  import kq_pkg::*;
  import kq_ro_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // weights and phasor of the samples of cycle t, during t-1
    input logic                   reference_valid,
    input sample_t [AdcLanes-1:0] weight,
    input sincos_t [AdcLanes-1:0] sine,
    input sincos_t [AdcLanes-1:0] cosine,

    // samples of cycle t, during t+1 (stage 1)
    input logic                       sample_valid,
    input sample_t [    AdcLanes-1:0] sample,
    input logic    [InShiftWidth-1:0] in_shift,

    // weighted samples before rounding, stage 2: wi = part_i + round_i
    output part_t [AdcLanes-1:0] part_i,
    output part_t [AdcLanes-1:0] part_q,
    output logic  [AdcLanes-1:0] round_i,
    output logic  [AdcLanes-1:0] round_q
);

  localparam int ProductWidth = SampleWidth + SincosWidth;
  localparam int RefShift = 16;
  localparam logic signed [ProductWidth-1:0] RefHalf = ProductWidth'(1 << (RefShift - 1));
  localparam logic signed [ProductWidth-1:0] RefHalfPlusOne = RefHalf + ProductWidth'(1);

  // ===========================================================================
  // Reference products, valid during cycle t
  // ===========================================================================

  logic                           product_valid_q;
  logic signed [ProductWidth-1:0] cos_product_q   [AdcLanes];
  logic signed [ProductWidth-1:0] sin_product_q   [AdcLanes];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= reference_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (reference_valid) begin
      for (int j = 0; j < AdcLanes; j++) begin
        cos_product_q[j] <= ProductWidth'(weight[j]) * ProductWidth'(cosine[j]);
        sin_product_q[j] <= ProductWidth'(weight[j]) * ProductWidth'(sine[j]);
      end
    end
  end

  // ===========================================================================
  // Stage 1: ci = rnd(W cos, 16), cq = rnd(-W sin, 16)
  // ===========================================================================

  ref_t ref_i_q[AdcLanes];
  ref_t ref_q_q[AdcLanes];

  // The negation is folded into the rounding adder as ~p + 1.
  always_ff @(posedge clk) begin
    if (product_valid_q) begin
      for (int j = 0; j < AdcLanes; j++) begin
        ref_i_q[j] <= ref_t'((cos_product_q[j] + RefHalf) >>> RefShift);
        ref_q_q[j] <= ref_t'((~sin_product_q[j] + RefHalfPlusOne) >>> RefShift);
      end
    end
  end

  // ===========================================================================
  // Stage 2: weighted products, shifted by h
  // ===========================================================================

  // |x ci| reaches 2^31, so the product needs PartWidth bits. The rounding
  // bit below the cut is kept apart and added by the integrator, so this
  // stage holds a multiply and a shift but no adder.
  function automatic logic signed [PartWidth:0] shifted(input logic signed [PartWidth-1:0] value,
                                                        input logic [InShiftWidth-1:0] shift);
    logic signed [PartWidth-1:0] whole;
    logic                        below;
    whole = value >>> shift;
    below = (shift == '0) ? 1'b0 : value[6'(shift)-1'b1];
    return {whole, below};
  endfunction

  always_ff @(posedge clk) begin
    if (sample_valid) begin
      for (int j = 0; j < AdcLanes; j++) begin
        {part_i[j], round_i[j]} <= shifted(
            PartWidth'(sample[j]) * PartWidth'(ref_i_q[j]), in_shift
        );
        {part_q[j], round_q[j]} <= shifted(
            PartWidth'(sample[j]) * PartWidth'(ref_q_q[j]), in_shift
        );
      end
    end
  end

endmodule
