// =============================================================================
// kq_issue_chk.sv : bound assertions for kq_issue
// =============================================================================

module kq_issue_chk
  import kq_pkg::*;
#(
    parameter int ChannelIndex = 0
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          active,
    input logic                          started,
    input logic                          run_start,
    input logic                          on,
    input ch_state_e                     state,
    input logic                          go,
    input logic                          prime,
    input logic                          stop,
    input logic                          pop,
    input logic                          queue_empty,
    input opcode_e                       head_op,
    input logic                          head_halt,
    input logic      [DurationWidth-1:0] head_duration,
    input logic                          restart,
    input logic                          swap,
    input logic                          swap_ready,
    input logic                          rdo_announce,
    input logic                          rdo_start,
    input logic      [  NumTriggers-1:0] trigger_waiting,
    input logic      [  NumTriggers-1:0] trigger_edge,
    input logic                          bar_arrive,
    input logic      [  NumChannels-1:0] bar_mask,
    input logic                          bar_release,
    input logic                          bar_failed,
    input logic                          err_valid,
    input err_code_e                     err_code,
    input logic                          late_flag_set,
    input logic                          invalid_flag_set
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Start spacing
  // ===========================================================================

  // gap is the number of cycles to the next start asked for by the last
  // popped instruction, counted from its start cycle.
  logic [DurationWidth-1:0] gap;
  logic                     timed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap   <= '0;
      timed <= 1'b0;
    end else if (pop) begin
      timed <= (head_op != OP_SYNC) && (head_op != OP_BAR);
      gap   <= head_duration;
    end else if (state != CH_RUNNING) begin
      timed <= 1'b0;
    end else begin
      gap <= gap - 1'b1;
    end
  end

  a_start_on_time :
  assert property (pop && timed |-> gap == DurationWidth'(1))
  else $error("kq_issue_chk[%0d]: next instruction taken %0d cycles early", ChannelIndex, gap - 1);

  a_start_not_missed :
  assert property (timed && gap == DurationWidth'(1) && state == CH_RUNNING |=> started || !active)
  else $error("kq_issue_chk[%0d]: timed start missed", ChannelIndex);

  a_sync_resume :
  assert property ((trigger_waiting & trigger_edge) != '0 |-> ##LSync started || !active)
  else $error("kq_issue_chk[%0d]: no start L_SYNC after the trigger edge", ChannelIndex);

  a_bar_resume :
  assert property (bar_release && (bar_arrive || state == CH_RUNNING) |-> ##(LBar + 1)
      started || !active)
  else $error("kq_issue_chk[%0d]: no start L_BAR after the barrier completed", ChannelIndex);

  a_pop_is_start :
  assert property (pop |=> started || !active)
  else $error("kq_issue_chk[%0d]: popped instruction did not start", ChannelIndex);

  // ===========================================================================
  // Activity
  // ===========================================================================

  a_active_only_running :
  assert property (state != CH_RUNNING |-> !active)
  else $error("kq_issue_chk[%0d]: active in state %s", ChannelIndex, state.name());

  a_active_needs_go :
  assert property ($rose(active) |-> $past(go) && $past(state) == CH_PRIMED)
  else $error("kq_issue_chk[%0d]: active again without go", ChannelIndex);

  a_start_active :
  assert property (started || run_start |-> active)
  else $error("kq_issue_chk[%0d]: start flag while inactive", ChannelIndex);

  a_run_start_once :
  assert property (run_start |-> $past(go))
  else $error("kq_issue_chk[%0d]: run start without go", ChannelIndex);

  a_stop_zero :
  assert property (stop && !prime |=> !active)
  else $error("kq_issue_chk[%0d]: active in the stop cycle", ChannelIndex);

  a_final_zero :
  assert property (state inside {CH_IDLE, CH_DONE, CH_HALTED, CH_STOPPED} |-> !active && !on)
  else $error("kq_issue_chk[%0d]: output in a final state", ChannelIndex);

  a_prime_idle :
  assert property (prime |-> !(state inside {CH_PRIMED, CH_RUNNING, CH_DRAINING}))
  else $error("kq_issue_chk[%0d]: prime to a busy channel", ChannelIndex);

  a_failed_sticky :
  assert property (bar_failed && !prime |=> bar_failed)
  else $error("kq_issue_chk[%0d]: failed flag cleared without START", ChannelIndex);

  // ===========================================================================
  // Queue and fetch
  // ===========================================================================

  a_pop_not_empty :
  assert property (pop |-> !queue_empty)
  else $error("kq_issue_chk[%0d]: queue popped while empty", ChannelIndex);

  a_pop_not_halt :
  assert property (pop |-> !head_halt)
  else $error("kq_issue_chk[%0d]: halting instruction popped", ChannelIndex);

  a_swap_ready :
  assert property (swap |-> restart && swap_ready)
  else $error("kq_issue_chk[%0d]: swap without restart or ready", ChannelIndex);

  // ===========================================================================
  // Requests and events
  // ===========================================================================

  a_rdo_start :
  assert property (rdo_announce |=> rdo_start)
  else $error("kq_issue_chk[%0d]: RDO announce without start", ChannelIndex);

  a_rdo_announce :
  assert property (rdo_start |-> $past(rdo_announce))
  else $error("kq_issue_chk[%0d]: RDO start without announce", ChannelIndex);

  a_bar_self :
  assert property (bar_arrive |-> bar_mask[ChannelIndex])
  else $error("kq_issue_chk[%0d]: BAR mask without the channel", ChannelIndex);

  a_flag_pulse :
  assert property (late_flag_set || invalid_flag_set |=> err_valid &&
      err_code inside {ERR_COND_LATE, ERR_COND_INVALID})
  else $error("kq_issue_chk[%0d]: violation flag without its log event", ChannelIndex);

  a_known :
  assert property (!$isunknown({active, started, state, pop, rdo_announce, err_valid}))
  else $error("kq_issue_chk[%0d]: unknown control", ChannelIndex);

endmodule

bind kq_issue kq_issue_chk #(
    .ChannelIndex(ChannelIndex)
) u_kq_issue_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .active          (issued.active),
    .started         (issued.start),
    .run_start       (issued.run_start),
    .on              (issued.on),
    .state           (state),
    .go              (start.go),
    .prime           (start.prime),
    .stop            (stop),
    .pop             (pop),
    .queue_empty     (queue_empty),
    .head_op         (head.op),
    .head_halt       (head.halt),
    .head_duration   (head.duration),
    .restart         (restart),
    .swap            (end_swap),
    .swap_ready      (instr.swap_ready),
    .rdo_announce    (rdo.announce),
    .rdo_start       (rdo_start),
    .trigger_waiting (trig.waiting),
    .trigger_edge    (trig.edge_seen),
    .bar_arrive      (bar.arrive),
    .bar_mask        (bar.mask),
    .bar_release     (bar.release_go),
    .bar_failed      (failed),
    .err_valid       (err_valid),
    .err_code        (err_code),
    .late_flag_set   (late_flag_set),
    .invalid_flag_set(invalid_flag_set)
);
