// =============================================================================
// kq_ram_1r1w.sv : one-read one-write RAM, macros or flop array
// =============================================================================

module kq_ram_1r1w #(
    parameter int Depth = 64,
    parameter int Width = 64
) (
    input  logic                     clk,
    input  logic                     read_en,
    input  logic [$clog2(Depth)-1:0] read_addr,
    output logic [        Width-1:0] read_data,
    input  logic                     write_en,
    input  logic [$clog2(Depth)-1:0] write_addr,
    input  logic [        Width-1:0] write_data
);

  // ===========================================================================
  // Array mapping
  // ===========================================================================

  localparam int MacroDepth = 64;
  localparam int MacroWidth = 64;
  // The synthesis flow refuses flop arrays above 4,096 bits.
  localparam int FlopBitsMax = 4096;
  localparam bit UseMacro = (Depth == MacroDepth) && (Width % MacroWidth == 0);
  localparam int Macros = Width / MacroWidth;

  if (UseMacro) begin : g_macro

    for (genvar slice = 0; slice < Macros; slice++) begin : g_slice
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .ren_in   (read_en),
          .raddr_in (read_addr),
          .rdata_out(read_data[slice*MacroWidth+:MacroWidth]),
          .wclk     (clk),
          .wen_in   (write_en),
          .waddr_in (write_addr),
          .wdata_in (write_data[slice*MacroWidth+:MacroWidth]),
          .wmask_in ({MacroWidth{1'b1}})
      );
    end

  end else begin : g_flops

    if (Depth * Width > FlopBitsMax) begin : g_too_large
      $error(
          "kq_ram_1r1w: %0d x %0d exceeds the %0d-bit flop array limit", Depth, Width, FlopBitsMax
      );
    end

    logic [Width-1:0] mem[Depth];

    // Same-address read and write returns the old word
    always_ff @(posedge clk) begin
      if (write_en) begin
        mem[write_addr] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_en) begin
        read_data <= mem[read_addr];
      end
    end

  end

endmodule
