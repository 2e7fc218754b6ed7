// =============================================================================
// kq_cover_cond.sv : conditioning chain mode cover points
// =============================================================================

module kq_cover_cond
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             dc_mode,
    input logic             qmc_zero,
    input logic             fir_zero,
    input logic             iir_zero,
    input logic             sat_zero,
    input logic [Lanes-1:0] skew_zero
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // RF mode
  // ===========================================================================

  c_rf_qmc :
  cover property (!dc_mode && !qmc_zero);
  c_rf_fir :
  cover property (!dc_mode && !fir_zero);
  c_rf_iir :
  cover property (!dc_mode && !iir_zero);
  c_rf_sat :
  cover property (!dc_mode && !sat_zero);
  c_rf_skew :
  cover property (!dc_mode && skew_zero != '1);

  // ===========================================================================
  // DC mode
  // ===========================================================================

  c_dc_qmc :
  cover property (dc_mode && !qmc_zero);
  c_dc_fir :
  cover property (dc_mode && !fir_zero);
  c_dc_iir :
  cover property (dc_mode && !iir_zero);
  c_dc_sat :
  cover property (dc_mode && !sat_zero);
  c_dc_skew :
  cover property (dc_mode && skew_zero != '1);

endmodule

bind kq_cond kq_cover_cond u_kq_cover_cond (
    .clk      (clk),
    .rst_n    (rst_n),
    .dc_mode  (dc_mode),
    .qmc_zero (pipe_zero[FirstStage]),
    .fir_zero (pipe_zero[FirStage]),
    .iir_zero (pipe_zero[IirStage]),
    .sat_zero (pipe_zero[SumStage]),
    .skew_zero(rotated_zero)
);
