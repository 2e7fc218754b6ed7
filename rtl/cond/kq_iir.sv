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

  localparam int TermWidth = GainWidth + InWidth;
  localparam int NumTerms = Lanes * (Lanes + 1) / 2;
  localparam int FeedUnits = 2;
  localparam int Products = NumTerms / FeedUnits;

  logic [NumSections-1:0][   Lanes-1:0][DecayWidth-1:0] decay;
  logic [NumSections-1:0][NumTerms-1:0][ GainWidth-1:0] gain;
  logic [NumSections-1:0][NumTerms-1:0][   InWidth-1:0] sample;
  logic [NumSections-1:0][NumTerms-1:0][ TermWidth-1:0] term;
  logic [NumSections-1:0][   Lanes-1:0][StateWidth-1:0] section;

  // ===========================================================================
  // Stages 15 and 16: sample delay
  // ===========================================================================

  kq_iir_delay u_delay (
      .clk      (clk),
      .x_i      (x_i),
      .x_delayed(x_delayed)
  );

  // ===========================================================================
  // Sections
  // ===========================================================================

  for (genvar k = 0; k < NumSections; k++) begin : g_section
    for (genvar p = 0; p < Lanes; p++) begin : g_lane
      assign decay[k][p] = coef_d[k][p];

      // Term p (p + 1) / 2 + i of the section is B[p-i] x_i.
      for (genvar i = 0; i <= p; i++) begin : g_term
        assign gain[k][p*(p+1)/2+i]   = coef_b[k][p-i];
        assign sample[k][p*(p+1)/2+i] = x_i[i];
      end
    end

    // The products of one section exceed a layout unit, so they are split
    // over two copies of one unit.
    for (genvar h = 0; h < FeedUnits; h++) begin : g_feed
      kq_iir_feed u_feed (
          .clk   (clk),
          .coef_b(gain[k][h*Products+:Products]),
          .x     (sample[k][h*Products+:Products]),
          .term  (term[k][h*Products+:Products])
      );
    end

    kq_iir_loop u_loop (
        .clk    (clk),
        .rst_n  (rst_n),
        .dc_mode(dc_mode),
        .zero   (zero),
        .coef_d (decay[k]),
        .term   (term[k]),
        .section(section[k])
    );
  end

  assign section_1 = section[0];
  assign section_2 = section[1];

endmodule
