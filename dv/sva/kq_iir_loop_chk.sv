// =============================================================================
// kq_iir_loop_chk.sv : bound assertions for kq_iir_loop
// =============================================================================

module kq_iir_loop_chk
  import kq_pkg::*;
#(
    localparam int StateWidth = 56,
    localparam int TotalWidth = 57
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         clear_q,
    input logic        [     Lanes-1:0][StateWidth-1:0] section,
    input logic signed [TotalWidth-1:0]                 loop_total[Lanes]
);

  localparam logic signed [TotalWidth-1:0] StateMax = (TotalWidth'(1) <<< (StateWidth - 1)) - 1;
  localparam logic signed [TotalWidth-1:0] StateMin = -(TotalWidth'(1) <<< (StateWidth - 1));

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // State range
  // ===========================================================================

  for (genvar p = 0; p < Lanes; p++) begin : g_lane
    logic signed [TotalWidth-1:0] value;
    logic signed [TotalWidth-1:0] total_q;
    logic                         open_q;

    assign value = TotalWidth'($signed(section[p]));

    // Register the sum and the clear, and compare flops of one edge only.
    // Under Verilator the sampled values of $past and of delayed operands
    // get mixed up between the instances of this loop.
    always_ff @(posedge clk) begin
      total_q <= loop_total[p];
      open_q  <= rst_n && !clear_q;
    end

    a_clamp_high :
    assert property (open_q && total_q > StateMax |-> value == StateMax)
    else $error("kq_iir_loop_chk: lane %0d not held at the top rail", p);

    a_clamp_low :
    assert property (open_q && total_q < StateMin |-> value == StateMin)
    else $error("kq_iir_loop_chk: lane %0d not held at the bottom rail", p);

    a_in_range :
    assert property (open_q && total_q <= StateMax && total_q >= StateMin |-> value == total_q)
    else $error("kq_iir_loop_chk: lane %0d differs from its unclamped sum", p);
  end

endmodule

bind kq_iir_loop kq_iir_loop_chk u_kq_iir_loop_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear_q   (clear_q),
    .section   (section),
    .loop_total(loop_total)
);
