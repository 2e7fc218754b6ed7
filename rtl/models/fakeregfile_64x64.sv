// =============================================================================
// fakeregfile_64x64.sv : behavioural model of the 64x64 1R1W register file
// =============================================================================

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int Words = 64;
  localparam int Bits = 64;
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

  // Bit-masked write
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
