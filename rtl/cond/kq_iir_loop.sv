// =============================================================================
// kq_iir_loop.sv : state loop of one IIR section
// =============================================================================

module kq_iir_loop
  import kq_pkg::*;
#(
    localparam int DecayWidth = 22,
    localparam int TermWidth  = 50,
    localparam int StateWidth = 56,
    localparam int NumTerms   = Lanes * (Lanes + 1) / 2
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                dc_mode,
    input  logic                                zero,
    input  logic [   Lanes-1:0][DecayWidth-1:0] coef_d,
    input  logic [NumTerms-1:0][ TermWidth-1:0] term,
    output logic [   Lanes-1:0][StateWidth-1:0] section
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int CutShift = 27;
  localparam int MultWidth = StateWidth - CutShift + 1;
  localparam int ProductWidth = DecayWidth + 1 + MultWidth;
  localparam int LoopWidth = StateWidth + 1;

  localparam logic signed [StateWidth-1:0] StateMax = {1'b0, {(StateWidth - 1) {1'b1}}};
  localparam logic signed [StateWidth-1:0] StateMin = {1'b1, {(StateWidth - 1) {1'b0}}};

  logic                                         clear_q;
  logic        [     Lanes-1:0][DecayWidth-1:0] decay_q;
  logic signed [StateWidth-1:0]                 state;
  logic signed [ MultWidth-1:0]                 multiplicand;
  logic signed [ LoopWidth-1:0]                 loop_total   [Lanes];

  // ===========================================================================
  // Arithmetic helpers
  // ===========================================================================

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
  // Stage 15: clear and decay registers
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_q <= 1'b1;
    end else begin
      clear_q <= zero || !dc_mode;
    end
  end

  // The decay is registered in the stage of the feed-forward products, so
  // both coefficient sets of a sample are the values present in the cycle
  // that sample enters.
  always_ff @(posedge clk) begin
    decay_q <= coef_d;
  end

  // ===========================================================================
  // Stage 16: state loop
  // ===========================================================================

  assign state = section[Lanes-1];

  // State cut to five fraction bits with a one appended. The cut keeps the
  // loop multiplier at 23 by 30 bits, and the appended half LSB centres its
  // error so that the state error stays below 2^-6 at any time constant.
  assign multiplicand = {state[StateWidth-1:CutShift], 1'b1};

  for (genvar p = 0; p < Lanes; p++) begin : g_lane
    localparam int FirstTerm = p * (p + 1) / 2;

    logic signed [ProductWidth-1:0] decay_product;
    logic signed [   LoopWidth-1:0] total;
    logic signed [  StateWidth-1:0] value_q;

    // The loop holds one multiply and one add chain in a single cycle, the
    // only such path in the filter. Every term arrives from a flop of the
    // feed-forward unit, so the adds can merge into the multiplier's
    // reduction tree.
    assign decay_product = $signed({1'b0, decay_q[p]}) * multiplicand;

    always_comb begin
      total = LoopWidth'(state) - LoopWidth'(decay_product);
      for (int i = 0; i <= p; i++) begin
        total = total + LoopWidth'($signed(term[FirstTerm+i]));
      end
    end

    assign loop_total[p] = total;

    // State and section output
    always_ff @(posedge clk) begin
      if (!rst_n || clear_q) begin
        value_q <= '0;
      end else begin
        value_q <= saturate(loop_total[p]);
      end
    end

    assign section[p] = value_q;
  end

endmodule
