// =============================================================================
// kq_link_crc.sv : one 16-bit word step of the link CRC
// =============================================================================

module kq_link_crc
  import kq_pkg::*;
(
    input  logic [LinkWordWidth-1:0] crc_i,
    input  logic [LinkWordWidth-1:0] word_i,
    output logic [LinkWordWidth-1:0] crc_o
);

  // bit-serial form, MSB first
  always_comb begin
    logic feedback;
    crc_o = crc_i;
    for (int i = LinkWordWidth - 1; i >= 0; i--) begin
      feedback = crc_o[LinkWordWidth-1] ^ word_i[i];
      crc_o    = {crc_o[LinkWordWidth-2:0], 1'b0};
      if (feedback) begin
        crc_o = crc_o ^ LinkCrcPoly;
      end
    end
  end

endmodule
