// =============================================================================
// kq_ro_nco.sv : readout NCO with two sine and cosine lanes
// =============================================================================

module kq_ro_nco
  import kq_pkg::*;
  import kq_ro_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input logic   clear,
    input phase_t step,
    input phase_t step_x6,
    input phase_t step_x7,

    // sine and cosine of the samples of cycle t, during cycle t-1
    output sincos_t [AdcLanes-1:0] sine,
    output sincos_t [AdcLanes-1:0] cosine
);

  // ===========================================================================
  // Accumulator
  // ===========================================================================

  // The phases of cycle t enter the sine stage in cycle t-4. The register
  // holds racc(c+1), and the step register of cycle c is rinc from c+1 on, so
  // racc(c+4) = racc(c+1) + 6 rinc and lane 1 adds one rinc more. The clear
  // comes in the cycle before racc must be zero, so it replaces racc(c+1) by 0.
  // The adder output feeds the table read of kq_sincos in the same cycle,
  // and the clear only drives the mux behind it.
  phase_t next_acc_q;
  phase_t phase      [AdcLanes];
  phase_t offset     [AdcLanes];

  assign offset[0] = step_x6;
  assign offset[1] = step_x7;

  for (genvar j = 0; j < AdcLanes; j++) begin : g_phase
    phase_t ahead;

    assign ahead    = next_acc_q + offset[j];
    assign phase[j] = clear ? offset[j] : ahead;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_acc_q <= '0;
    end else if (clear) begin
      next_acc_q <= step << 1;
    end else begin
      next_acc_q <= next_acc_q + (step << 1);
    end
  end

  // ===========================================================================
  // Sine and cosine, three stages
  // ===========================================================================

  for (genvar j = 0; j < AdcLanes; j++) begin : g_lane
    kq_sincos u_sincos (
        .clk   (clk),
        .rst_n (rst_n),
        .phase (phase[j]),
        .sine  (sine[j]),
        .cosine(cosine[j])
    );
  end

endmodule
