// =============================================================================
// kq_cover_trigger.sv : glitch one cycle shorter than the filter
// =============================================================================

module kq_cover_trigger
  import kq_pkg::*;
#(
    parameter int WidthBits = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [NumTriggers-1:0]                glitch,
    input logic [NumTriggers-1:0][WidthBits-1:0] run_length,
    input logic [NumTriggers-1:0][WidthBits-1:0] window
);

  logic [NumTriggers-1:0] one_short;

  // A glitch is seen when the level returns, with the rejected run still held.
  always_comb begin
    for (int n = 0; n < NumTriggers; n++) begin
      one_short[n] = glitch[n] && (run_length[n] + 1'b1 == window[n]);
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Glitch filter
  // ===========================================================================

  c_glitch_one_short :
  cover property (one_short != '0);

endmodule

bind kq_trigger kq_cover_trigger #(
    .WidthBits(WidthBits)
) u_kq_cover_trigger (
    .clk(clk),
    .rst_n(rst_n),
    .glitch(glitch),
    .run_length({
      g_filter[3].run_length, g_filter[2].run_length, g_filter[1].run_length, g_filter[0].run_length
    }),
    .window({g_filter[3].window, g_filter[2].window, g_filter[1].window, g_filter[0].window})
);
