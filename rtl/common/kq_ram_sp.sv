// =============================================================================
// kq_ram_sp.sv : single-port RAM, macro or flop array
// =============================================================================

module kq_ram_sp #(
    parameter int Depth = 256,
    parameter int Width = 256
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     write,
    input  logic [$clog2(Depth)-1:0] addr,
    input  logic [        Width-1:0] wdata,
    output logic [        Width-1:0] rdata
);

  // ===========================================================================
  // Array mapping
  // ===========================================================================

  localparam int MacroDepth = 256;
  localparam int MacroWidth = 256;
  // The synthesis flow refuses flop arrays above 4,096 bits.
  localparam int FlopBitsMax = 4096;
  localparam bit UseMacro = (Depth == MacroDepth) && (Width == MacroWidth);

  if (UseMacro) begin : g_macro

    fakeram7_256x256 u_macro (
        .clk    (clk),
        .ce_in  (en),
        .we_in  (write),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );

  end else begin : g_flops

    if (Depth * Width > FlopBitsMax) begin : g_too_large
      $error(
          "kq_ram_sp: %0d x %0d exceeds the %0d-bit flop array limit", Depth, Width, FlopBitsMax
      );
    end

    logic [Width-1:0] mem[Depth];

    // Read returns the old word on a write to the same address
    always_ff @(posedge clk) begin
      if (en) begin
        if (write) begin
          mem[addr] <= wdata;
        end
        rdata <= mem[addr];
      end
    end

  end

endmodule
