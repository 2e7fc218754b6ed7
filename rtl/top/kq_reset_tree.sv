// =============================================================================
// kq_reset_tree.sv : registered fan-out of the synchronous reset
// =============================================================================

module kq_reset_tree #(
    parameter int Leaves
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic [Leaves-1:0] leaf_rst_n,
    output logic              port_enable
);

  logic pin_q;
  logic settled_q;

  // ===========================================================================
  // Pin stage
  // ===========================================================================

  // No flop of the tree is reset, because each one carries the reset itself.
  always_ff @(posedge clk) begin
    pin_q <= rst_n;
  end

  // ===========================================================================
  // Leaf stage
  // ===========================================================================

  // One flop per unit, so that each reset net starts next to the unit it
  // drives. The keep attribute stops synthesis from merging the equal flops.
  for (genvar leaf = 0; leaf < Leaves; leaf++) begin : g_leaf
    logic leaf_q;

    (* keep *)
    always_ff @(posedge clk) begin
      leaf_q <= pin_q;
    end

    assign leaf_rst_n[leaf] = leaf_q;
  end

  // ===========================================================================
  // Port gate
  // ===========================================================================

  // The ports close in the first cycle rst_n is low and open again with the
  // units, two cycles after it rises.
  always_ff @(posedge clk) begin
    settled_q <= rst_n && pin_q;
  end

  assign port_enable = rst_n && settled_q;

endmodule
