// =============================================================================
// kq_sync2.sv : two-flop synchronizer for asynchronous inputs
// =============================================================================

module kq_sync2 #(
    parameter int Width = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [Width-1:0] async_i,
    output logic [Width-1:0] sync_o
);

  logic [Width-1:0] capture;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture <= '0;
      sync_o  <= '0;
    end else begin
      capture <= async_i;
      sync_o  <= capture;
    end
  end

endmodule
