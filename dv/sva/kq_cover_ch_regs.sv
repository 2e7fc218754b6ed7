// =============================================================================
// kq_cover_ch_regs.sv : halt class and channel stop cover points
// =============================================================================

module kq_cover_ch_regs
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input ch_state_e state,
    input err_code_e halt_code,
    input logic      busy,
    input logic      stop
);

  logic halted_last;
  logic halt;

  always_ff @(posedge clk) begin
    halted_last <= state == CH_HALTED;
  end

  assign halt = state == CH_HALTED && !halted_last;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Halts
  // ===========================================================================

  c_halt_illegal_opcode :
  cover property (halt && halt_code == ERR_ILLEGAL_OPCODE);
  c_halt_illegal_field :
  cover property (halt && halt_code == ERR_ILLEGAL_FIELD);
  c_halt_zero_duration :
  cover property (halt && halt_code == ERR_ZERO_DURATION);
  c_halt_env_range :
  cover property (halt && halt_code == ERR_ENV_RANGE);
  c_halt_short_end :
  cover property (halt && halt_code == ERR_SHORT_END);
  c_halt_fetch_past_end :
  cover property (halt && halt_code == ERR_FETCH_PAST_END);
  c_halt_sync_timeout :
  cover property (halt && halt_code == ERR_SYNC_TIMEOUT);
  c_halt_bar_timeout :
  cover property (halt && halt_code == ERR_BAR_TIMEOUT);
  c_halt_bar_member :
  cover property (halt && halt_code == ERR_BAR_MEMBER_HALTED);

  // ===========================================================================
  // Stop
  // ===========================================================================

  c_stop_busy :
  cover property (stop && busy);

endmodule

bind kq_ch_regs kq_cover_ch_regs u_kq_cover_ch_regs (
    .clk      (clk),
    .rst_n    (rst_n),
    .state    (state),
    .halt_code(halt_code),
    .busy     (busy),
    .stop     (stop)
);
