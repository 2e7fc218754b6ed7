// =============================================================================
// kq_cover_decode.sv : condition field of the control opcodes
// =============================================================================

module kq_cover_decode
  import kq_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       taken,
    input opcode_e    opcode,
    input cond_mode_e cond_mode
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Reserved condition field
  // ===========================================================================

  // The decoder halts these words and passes COND_ALWAYS on, so the issue
  // decision never sees their condition field.
  c_rdo_if_set :
  cover property (taken && opcode == OP_RDO && cond_mode == COND_IF_SET);
  c_rdo_if_clear :
  cover property (taken && opcode == OP_RDO && cond_mode == COND_IF_CLEAR);
  c_rdo_illegal :
  cover property (taken && opcode == OP_RDO && cond_mode == COND_ILLEGAL);
  c_wait_if_set :
  cover property (taken && opcode == OP_WAIT && cond_mode == COND_IF_SET);
  c_wait_if_clear :
  cover property (taken && opcode == OP_WAIT && cond_mode == COND_IF_CLEAR);
  c_wait_illegal :
  cover property (taken && opcode == OP_WAIT && cond_mode == COND_ILLEGAL);
  c_sync_if_set :
  cover property (taken && opcode == OP_SYNC && cond_mode == COND_IF_SET);
  c_sync_if_clear :
  cover property (taken && opcode == OP_SYNC && cond_mode == COND_IF_CLEAR);
  c_sync_illegal :
  cover property (taken && opcode == OP_SYNC && cond_mode == COND_ILLEGAL);
  c_bar_if_set :
  cover property (taken && opcode == OP_BAR && cond_mode == COND_IF_SET);
  c_bar_if_clear :
  cover property (taken && opcode == OP_BAR && cond_mode == COND_IF_CLEAR);
  c_bar_illegal :
  cover property (taken && opcode == OP_BAR && cond_mode == COND_ILLEGAL);
  c_end_if_set :
  cover property (taken && opcode == OP_END && cond_mode == COND_IF_SET);
  c_end_if_clear :
  cover property (taken && opcode == OP_END && cond_mode == COND_IF_CLEAR);
  c_end_illegal :
  cover property (taken && opcode == OP_END && cond_mode == COND_ILLEGAL);

endmodule

bind kq_decode kq_cover_decode u_kq_cover_decode (
    .clk      (clk),
    .rst_n    (rst_n),
    .taken    (word_valid && word_ready && !word_past_end),
    .opcode   (opcode),
    .cond_mode(cond_mode)
);
