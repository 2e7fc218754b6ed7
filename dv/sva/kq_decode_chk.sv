// =============================================================================
// kq_decode_chk.sv : bound assertions for kq_decode
// =============================================================================

module kq_decode_chk
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // raw words
    input logic word_valid,
    input logic word_ready,

    // decoded instructions
    input logic   valid,
    input logic   ready,
    input instr_t instr,
    input logic   restart
);

  localparam int StreamWidth = ProgAddrWidth + 1;

  logic                   transfer;
  logic [StreamWidth-1:0] expected;
  logic                   finished;

  assign transfer = valid && ready;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  a_valid_held :
  assert property (valid && !ready ##1 !restart |-> valid && $stable(instr))
  else $error("kq_decode_chk: instruction dropped or changed before it was taken");

  a_restart_flush :
  assert property (restart |-> !valid && !word_ready)
  else $error("kq_decode_chk: transfer in a restart cycle");

  a_restart_empty :
  assert property (restart |=> !valid)
  else $error("kq_decode_chk: instruction offered in the cycle after a restart");

  a_word_accept :
  assert property (word_ready && !restart |-> !valid || ready)
  else $error("kq_decode_chk: word accepted over a held instruction");

  a_word_loaded :
  assert property (word_valid && word_ready |=> valid || restart)
  else $error("kq_decode_chk: accepted word not offered in the next cycle");

  a_known :
  assert property (!$isunknown({valid, word_ready}))
  else $error("kq_decode_chk: unknown handshake");

  a_known_instr :
  assert property (valid |-> !$isunknown(instr))
  else $error("kq_decode_chk: unknown instruction fields");

  // ===========================================================================
  // Program order
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      expected <= '0;
      finished <= 1'b0;
    end else if (transfer) begin
      expected <= expected + 1'b1;
      finished <= (instr.halt_code == ERR_FETCH_PAST_END);
    end
  end

  a_pc_sequence :
  assert property (transfer && !expected[ProgAddrWidth] |->
                   instr.pc == expected[ProgAddrWidth-1:0] &&
                   instr.halt_code != ERR_FETCH_PAST_END)
  else $error("kq_decode_chk: instruction %0d after a restart has pc %0d", expected, instr.pc);

  a_past_end :
  assert property (transfer && expected[ProgAddrWidth] |-> instr.halt &&
                   instr.halt_code == ERR_FETCH_PAST_END)
  else $error("kq_decode_chk: no past-end halt after the last address");

  a_after_end :
  assert property (finished |-> !valid)
  else $error("kq_decode_chk: instruction offered after the past-end halt");

  // ===========================================================================
  // Instruction fields
  // ===========================================================================

  a_halt_code :
  assert property (valid |-> instr.halt == (instr.halt_code != ERR_NONE))
  else $error("kq_decode_chk: halt flag disagrees with code %0h", instr.halt_code);

  a_halt_inert :
  assert property (valid && instr.halt |-> !instr.amp_upd && !instr.freq_upd && !instr.phase_upd)
  else $error("kq_decode_chk: illegal instruction carries an update");

  a_cond_legal :
  assert property (valid && !instr.halt |-> instr.cond_mode != COND_ILLEGAL)
  else $error("kq_decode_chk: legal instruction with condition 3");

  a_control_duration :
  assert property (valid && (instr.op == OP_SYNC || instr.op == OP_BAR) |-> instr.duration == '0)
  else $error("kq_decode_chk: SYNC or BAR with a duration");

  a_legal_opcode :
  assert property (valid && !instr.halt |-> instr.op inside {OP_STA, OP_STF, OP_STP, OP_STAP,
                                                               OP_RDO, OP_WAIT, OP_SYNC, OP_BAR,
                                                               OP_END})
  else $error("kq_decode_chk: legal instruction with opcode %0h", instr.op);

  a_timed_duration :
  assert property (valid && !instr.halt && !(instr.op inside {OP_SYNC, OP_BAR}) |->
      instr.duration != '0)
  else $error("kq_decode_chk: legal instruction with a zero duration");

  a_end_duration :
  assert property (valid && !instr.halt && instr.op == OP_END |->
      instr.duration >= DurationWidth'(LSwap))
  else $error("kq_decode_chk: legal END shorter than L_SWAP");

endmodule

bind kq_decode kq_decode_chk u_kq_decode_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .word_valid(word_valid),
    .word_ready(word_ready),
    .valid     (instr.valid),
    .ready     (instr.ready),
    .instr     (instr.instr),
    .restart   (instr.restart)
);
