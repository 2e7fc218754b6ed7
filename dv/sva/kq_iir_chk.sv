// =============================================================================
// kq_iir_chk.sv : bound assertions for kq_iir
// =============================================================================

module kq_iir_chk
  import kq_pkg::*;
#(
    localparam int InWidth    = 20,
    localparam int StateWidth = 56
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             dc_mode,
    input logic                             zero,
    input logic [Lanes-1:0][   InWidth-1:0] x_i,
    input logic [Lanes-1:0][   InWidth-1:0] x_delayed,
    input logic [Lanes-1:0][StateWidth-1:0] section_1,
    input logic [Lanes-1:0][StateWidth-1:0] section_2
);

  localparam int Latency = 2;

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

endmodule

bind kq_iir kq_iir_chk u_kq_iir_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .dc_mode  (dc_mode),
    .zero     (zero),
    .x_i      (x_i),
    .x_delayed(x_delayed),
    .section_1(section_1),
    .section_2(section_2)
);
