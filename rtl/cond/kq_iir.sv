// =============================================================================
// kq_iir.sv : two-section bias-tee IIR in look-ahead form
// =============================================================================

module kq_iir
  import kq_pkg::*;
#(
    localparam int InWidth     = 20,
    localparam int DecayWidth  = 22,
    localparam int GainWidth   = 30,
    localparam int StateWidth  = 56,
    localparam int NumSections = 2
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         dc_mode,
    input  logic                                         zero,
    input  logic        [     Lanes-1:0][   InWidth-1:0] x_i,
    input  logic        [DecayWidth-1:0]                 coef_d   [NumSections][Lanes],
    input  logic signed [ GainWidth-1:0]                 coef_b   [NumSections][Lanes],
    output logic        [     Lanes-1:0][   InWidth-1:0] x_delayed,
    output logic        [     Lanes-1:0][StateWidth-1:0] section_1,
    output logic        [     Lanes-1:0][StateWidth-1:0] section_2
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int CutShift = 27;
  localparam int MultWidth = StateWidth - CutShift + 1;
  localparam int ProductWidth = DecayWidth + 1 + MultWidth;
  localparam int TermWidth = GainWidth + InWidth;
  localparam int LoopWidth = StateWidth + 1;

  localparam logic signed [StateWidth-1:0] StateMax = {1'b0, {(StateWidth - 1) {1'b1}}};
  localparam logic signed [StateWidth-1:0] StateMin = {1'b1, {(StateWidth - 1) {1'b0}}};

  logic                                      clear_q;
  logic        [     Lanes-1:0][InWidth-1:0] x_q;
  logic        [DecayWidth-1:0]              decay_q      [NumSections] [Lanes];
  logic signed [StateWidth-1:0]              state        [NumSections];
  logic signed [ MultWidth-1:0]              multiplicand [NumSections];
  logic signed [StateWidth-1:0]              section_value[NumSections] [Lanes];
  logic signed [ LoopWidth-1:0]              loop_total   [NumSections] [Lanes];

  // ===========================================================================
  // Arithmetic helpers
  // ===========================================================================

  function automatic logic signed [TermWidth-1:0] feed_term(input logic signed [GainWidth-1:0] gain,
                                                            input logic [InWidth-1:0] sample);
    return TermWidth'(gain) * TermWidth'($signed(sample));
  endfunction

  function automatic logic signed [StateWidth-1:0] saturate(
      input logic signed [LoopWidth-1:0] value);
    logic sign;
    logic fits;
    sign = value[LoopWidth-1];
    fits = (value[LoopWidth-1:StateWidth-1] == {(LoopWidth - StateWidth + 1) {sign}});
    if (fits) begin
      return value[StateWidth-1:0];
    end
    return sign ? StateMin : StateMax;
  endfunction

  // ===========================================================================
  // Stage 15: sample, mask and coefficient registers
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_q <= 1'b1;
    end else begin
      clear_q <= zero || !dc_mode;
    end
  end

  // The decay is registered with the samples, so both coefficient sets of a
  // sample are the values present in the cycle that sample enters.
  always_ff @(posedge clk) begin
    x_q     <= x_i;
    decay_q <= coef_d;
  end

  // ===========================================================================
  // Sections
  // ===========================================================================

  for (genvar k = 0; k < NumSections; k++) begin : g_section
    assign state[k] = section_value[k][Lanes-1];

    // State cut to five fraction bits with a one appended. The cut keeps the
    // loop multiplier at 23 by 30 bits, and the appended half LSB centres its
    // error so that the state error stays below 2^-6 at any time constant.
    assign multiplicand[k] = {state[k][StateWidth-1:CutShift], 1'b1};

    for (genvar p = 0; p < Lanes; p++) begin : g_lane
      logic signed [   TermWidth-1:0] term_q        [p+1];
      logic signed [ProductWidth-1:0] decay_product;
      logic signed [   LoopWidth-1:0] total;
      logic signed [  StateWidth-1:0] value_q;

      // Stage 15: feed-forward products B[p-i] x_i
      always_ff @(posedge clk) begin
        for (int i = 0; i <= p; i++) begin
          term_q[i] <= feed_term(coef_b[k][p-i], x_i[i]);
        end
      end

      // The state loop holds one multiply and one add chain in a single cycle,
      // the only such path in the block. Every other operand of the sum comes
      // from a flop, so the adds can merge into the multiplier's reduction tree.
      assign decay_product = $signed({1'b0, decay_q[k][p]}) * multiplicand[k];

      always_comb begin
        total = LoopWidth'(state[k]) - LoopWidth'(decay_product);
        for (int i = 0; i <= p; i++) begin
          total = total + LoopWidth'(term_q[i]);
        end
      end

      assign loop_total[k][p] = total;

      // Stage 16: state and section outputs
      always_ff @(posedge clk) begin
        if (!rst_n || clear_q) begin
          value_q <= '0;
        end else begin
          value_q <= saturate(loop_total[k][p]);
        end
      end

      assign section_value[k][p] = value_q;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_ff @(posedge clk) begin
    x_delayed <= x_q;
  end

  for (genvar p = 0; p < Lanes; p++) begin : g_out
    assign section_1[p] = section_value[0][p];
    assign section_2[p] = section_value[1][p];
  end

endmodule
