// =============================================================================
// kq_iir_delay.sv : two-cycle sample delay around the IIR
// =============================================================================

module kq_iir_delay
  import kq_pkg::*;
#(
    localparam int InWidth = 20
) (
    input  logic                          clk,
    input  logic [Lanes-1:0][InWidth-1:0] x_i,
    output logic [Lanes-1:0][InWidth-1:0] x_delayed
);

  logic [Lanes-1:0][InWidth-1:0] x_q;

  always_ff @(posedge clk) begin
    x_q       <= x_i;
    x_delayed <= x_q;
  end

endmodule
