// =============================================================================
// kq_iir_syn.sv : IIR state loop of section 1 for layout
// =============================================================================

module kq_iir_syn
  import kq_pkg::*;
#(
    localparam int InWidth     = 20,
    localparam int DecayWidth  = 22,
    localparam int GainWidth   = 30,
    localparam int StateWidth  = 56,
    localparam int NumSections = 2
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             dc_mode,
    input  logic                             zero,
    input  logic [Lanes-1:0][   InWidth-1:0] x_i,
    input  logic [Lanes-1:0][DecayWidth-1:0] coef_d,
    output logic [Lanes-1:0][   InWidth-1:0] x_delayed,
    output logic [Lanes-1:0][StateWidth-1:0] section_1,
    output logic [Lanes-1:0][StateWidth-1:0] section_2
);

  logic        [DecayWidth-1:0] decay[NumSections][Lanes];
  logic signed [ GainWidth-1:0] gain [NumSections][Lanes];

  // A gain of one turns the feed-forward multipliers into wires, and a decay
  // of zero removes the loop multipliers of section 2, which are the same as
  // those of section 1. So the unit fits a layout of its own, and section 1
  // keeps its state loops in full, each term arriving from a flop.
  for (genvar k = 0; k < NumSections; k++) begin : g_section
    for (genvar p = 0; p < Lanes; p++) begin : g_lane
      assign decay[k][p] = (k == 0) ? coef_d[p] : '0;
      assign gain[k][p]  = GainWidth'(1);
    end
  end

  kq_iir u_iir (
      .clk      (clk),
      .rst_n    (rst_n),
      .dc_mode  (dc_mode),
      .zero     (zero),
      .x_i      (x_i),
      .coef_d   (decay),
      .coef_b   (gain),
      .x_delayed(x_delayed),
      .section_1(section_1),
      .section_2(section_2)
  );

endmodule
