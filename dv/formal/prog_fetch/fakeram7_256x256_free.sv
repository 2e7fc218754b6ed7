// =============================================================================
// fakeram7_256x256_free.sv : macro with free read data for proofs
// =============================================================================

// Every read returns an arbitrary line, so a proof holds for any bank
// contents.
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  (* anyseq *) logic [255:0] free_line;

  assign rd_out = free_line;

endmodule
