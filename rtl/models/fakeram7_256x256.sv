// =============================================================================
// fakeram7_256x256.sv : behavioural model of the 256x256 SRAM macro
// =============================================================================

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int Words = 256;
  localparam int Bits = 256;
  localparam int WordChunk = 32;

  logic [Bits-1:0] mem[Words];

  // Power-up contents are random, as in the macro, so no design may rely on them.
  initial begin
    for (int word = 0; word < Words; word++) begin
      for (int chunk = 0; chunk < Bits / WordChunk; chunk++) begin
        mem[word][chunk*WordChunk+:WordChunk] = $urandom;
      end
    end
  end

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end
  end

endmodule
