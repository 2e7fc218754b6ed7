// =============================================================================
// kq_cover_trigger.sv : short glitches, link edges and broken marks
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
    input logic [NumTriggers-1:0][WidthBits-1:0] window,

    input logic [NumTriggers-1:0] source,
    input logic [NumTriggers-1:0] source_last,
    input logic [NumTriggers-1:0] fire,
    input logic [NumTriggers-1:0] pin_edge,
    input logic                   mark_broken,
    input logic [NumTriggers-1:0] broken_clear,
    input logic                   source_locked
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

  // ===========================================================================
  // Link source
  // ===========================================================================

  c_link_edge :
  cover property ((fire & source) != '0);
  c_pin_edge_to_link :
  cover property (pin_edge != '0);
  c_broken_mark :
  cover property (mark_broken && source_last != '0);
  c_broken_mark_with_clear :
  cover property (mark_broken && (source_last & broken_clear) != '0);
  c_source_locked :
  cover property (source_locked);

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
    .window({g_filter[3].window, g_filter[2].window, g_filter[1].window, g_filter[0].window}),
    .source(source),
    .source_last(source_last),
    .fire(link.fire),
    .pin_edge(link.pin_edge),
    .mark_broken(link.mark_broken),
    .broken_clear(broken_clear),
    .source_locked(source_locked)
);
