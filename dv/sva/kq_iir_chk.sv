// =============================================================================
// kq_iir_chk.sv : bound assertions for kq_iir
// =============================================================================

module kq_iir_chk
  import kq_pkg::*;
#(
    localparam int InWidth     = 20,
    localparam int StateWidth  = 56,
    localparam int TotalWidth  = 57,
    localparam int NumSections = 2
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         dc_mode,
    input logic                                         zero,
    input logic                                         clear_q,
    input logic        [     Lanes-1:0][   InWidth-1:0] x_i,
    input logic        [     Lanes-1:0][   InWidth-1:0] x_delayed,
    input logic        [     Lanes-1:0][StateWidth-1:0] section_1,
    input logic        [     Lanes-1:0][StateWidth-1:0] section_2,
    input logic signed [TotalWidth-1:0]                 loop_total   [NumSections][Lanes],
    input logic signed [StateWidth-1:0]                 section_value[NumSections][Lanes]
);

  localparam int Latency = 2;

  localparam logic signed [TotalWidth-1:0] StateMax = (TotalWidth'(1) <<< (StateWidth - 1)) - 1;
  localparam logic signed [TotalWidth-1:0] StateMin = -(TotalWidth'(1) <<< (StateWidth - 1));

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Mask and mode
  // ===========================================================================

  a_masked_clear :
  assert property (zero |-> ##Latency section_1 == '0 && section_2 == '0)
  else $error("kq_iir_chk: section outputs not zero after a masked cycle");

  a_rf_bypass :
  assert property (!dc_mode |-> ##Latency section_1 == '0 && section_2 == '0)
  else $error("kq_iir_chk: section outputs not zero in RF mode");

  a_x_latency :
  assert property (1'b1 |-> ##Latency x_delayed == $past(x_i, Latency))
  else $error("kq_iir_chk: x_delayed %h, expected %h", x_delayed, $past(x_i, Latency));

  // ===========================================================================
  // State range
  // ===========================================================================

  for (genvar k = 0; k < NumSections; k++) begin : g_section
    for (genvar p = 0; p < Lanes; p++) begin : g_lane
      logic signed [TotalWidth-1:0] value;
      logic signed [TotalWidth-1:0] total_q;
      logic                         open_q;

      assign value = TotalWidth'(section_value[k][p]);

      // Register the sum and the clear, and compare flops of one edge only.
      // Under Verilator the sampled values of $past and of delayed operands
      // get mixed up between the instances of this loop.
      always_ff @(posedge clk) begin
        total_q <= loop_total[k][p];
        open_q  <= rst_n && !clear_q;
      end

      a_clamp_high :
      assert property (open_q && total_q > StateMax |-> value == StateMax)
      else $error("kq_iir_chk: section %0d lane %0d not held at the top rail", k + 1, p);

      a_clamp_low :
      assert property (open_q && total_q < StateMin |-> value == StateMin)
      else $error("kq_iir_chk: section %0d lane %0d not held at the bottom rail", k + 1, p);

      a_in_range :
      assert property (open_q && total_q <= StateMax && total_q >= StateMin |-> value == total_q)
      else $error("kq_iir_chk: section %0d lane %0d differs from its unclamped sum", k + 1, p);
    end
  end

endmodule

bind kq_iir kq_iir_chk u_kq_iir_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .dc_mode      (dc_mode),
    .zero         (zero),
    .clear_q      (clear_q),
    .x_i          (x_i),
    .x_delayed    (x_delayed),
    .section_1    (section_1),
    .section_2    (section_2),
    .loop_total   (loop_total),
    .section_value(section_value)
);
