// =============================================================================
// kq_charge_sense_chk.sv : bound assertions for kq_charge_sense
// =============================================================================

module kq_charge_sense_chk (
    input logic clk,
    input logic rst_n,
    input logic valid_2,
    input logic first_2,
    input logic valid_3,
    input logic first_3
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Pipeline flags. A reset of one cycle clears stage 3 while $past still
  // reads stage 2 of the reset cycle.
  a_stage_3_follows :
  assert property ({valid_3, first_3} == ($past(rst_n) ? $past({valid_2, first_2}) : 2'b00))
  else $error("kq_charge_sense_chk: stage 3 flags do not follow stage 2");

endmodule

bind kq_charge_sense kq_charge_sense_chk u_kq_charge_sense_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_2(valid_2_q),
    .first_2(first_2_q),
    .valid_3(valid_3_q),
    .first_3(first_3_q)
);
