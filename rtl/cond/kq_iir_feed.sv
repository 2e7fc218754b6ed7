// =============================================================================
// kq_iir_feed.sv : half the feed-forward products of one IIR section
// =============================================================================

module kq_iir_feed
  import kq_pkg::*;
#(
    localparam int InWidth   = 20,
    localparam int GainWidth = 30,
    localparam int TermWidth = GainWidth + InWidth,
    localparam int Products  = Lanes * (Lanes + 1) / 4
) (
    input  logic                               clk,
    input  logic [Products-1:0][GainWidth-1:0] coef_b,
    input  logic [Products-1:0][  InWidth-1:0] x,
    output logic [Products-1:0][TermWidth-1:0] term
);

  // ===========================================================================
  // Arithmetic helpers
  // ===========================================================================

  function automatic logic signed [TermWidth-1:0] feed_term(input logic signed [GainWidth-1:0] gain,
                                                            input logic [InWidth-1:0] sample);
    return TermWidth'(gain) * TermWidth'($signed(sample));
  endfunction

  // ===========================================================================
  // Stage 15: products B[p-i] x_i
  // ===========================================================================

  always_ff @(posedge clk) begin
    for (int n = 0; n < Products; n++) begin
      term[n] <= feed_term(coef_b[n], x[n]);
    end
  end

endmodule
