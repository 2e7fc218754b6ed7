// =============================================================================
// kq_issue_chk.sv : bound assertions for kq_issue
// =============================================================================

module kq_issue_chk
  import kq_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic      [ChannelIdWidth-1:0] channel_index,
    input logic                           active,
    input logic                           started,
    input logic                           run_start,
    input logic                           on,
    input ch_state_e                      state,
    input logic                           go,
    input logic                           prime,
    input logic                           stop,
    input logic                           take,
    input logic                           pop,
    input logic                           scheduling,
    input logic                           queue_empty,
    input opcode_e                        head_op,
    input logic                           head_halt,
    input logic      [ DurationWidth-1:0] head_duration,
    input logic      [  TimeoutWidth-1:0] timeout_value,
    input logic                           kill,
    input logic                           wait_halt,
    input logic                           line_busy,
    input logic                           restart,
    input logic                           swap,
    input logic                           swap_ready,
    input logic                           rdo_announce,
    input logic                           rdo_cut,
    input logic                           sync_edge,
    input logic                           sync_expiry,
    input logic                           sync_broken,
    input logic                           sync_refused,
    input logic      [   NumTriggers-1:0] trigger_edge,
    input logic      [   NumTriggers-1:0] trigger_broken,
    input logic      [TriggerIdWidth-1:0] trigger,
    input logic      [   NumTriggers-1:0] trigger_waiting,
    input logic                           bar_wait,
    input logic                           bar_arrive,
    input logic      [   NumChannels-1:0] bar_mask,
    input logic      [  TimeoutWidth-1:0] bar_timeout,
    input logic                           bar_release,
    input logic                           bar_halt,
    input logic                           bar_failed,
    input logic                           err_valid,
    input err_code_e                      err_code,
    input logic                           late_flag_set,
    input logic                           invalid_flag_set
);

  localparam int Lead = LAnn + 1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Decision spacing
  // ===========================================================================

  // gap is the number of cycles to the next decision asked for by the last
  // popped instruction, counted from its own decision cycle.
  logic [DurationWidth-1:0] gap;
  logic                     timed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap   <= '0;
      timed <= 1'b0;
    end else if (pop) begin
      timed <= (head_op != OP_SYNC) && (head_op != OP_BAR);
      gap   <= head_duration;
    end else if (!scheduling) begin
      timed <= 1'b0;
    end else begin
      gap <= gap - 1'b1;
    end
  end

  a_take_on_time :
  assert property (take && timed |-> gap == DurationWidth'(1))
  else $error("kq_issue_chk[%0d]: next instruction taken %0d cycles early", channel_index, gap - 1);

  a_take_not_missed :
  assert property (timed && gap == DurationWidth'(1) && scheduling && !kill && !stop |-> take)
  else $error("kq_issue_chk[%0d]: timed decision missed", channel_index);

  a_pop_is_start :
  assert property (pop |-> ##Lead started || !active)
  else $error("kq_issue_chk[%0d]: popped instruction did not start L_ANN + 1 later", channel_index);

  a_sync_resume :
  assert property (sync_edge |-> ##LSync started || !active)
  else $error("kq_issue_chk[%0d]: no start L_SYNC after the trigger edge", channel_index);

  // The release reaches the channel two cycles after the last arrival.
  a_bar_resume :
  assert property (bar_release |-> ##(LBar-2) started || !active)
  else $error("kq_issue_chk[%0d]: no start L_BAR after the barrier completed", channel_index);

  a_wait_halt_line_empty :
  assert property (wait_halt |-> !line_busy)
  else $error("kq_issue_chk[%0d]: SYNC or BAR halt with words in the line", channel_index);

  a_kill_not_take :
  assert property (kill |-> !take)
  else $error("kq_issue_chk[%0d]: decision taken in a halt or stop cycle", channel_index);

  // ===========================================================================
  // Activity
  // ===========================================================================

  a_active_only_running :
  assert property (state != CH_RUNNING |-> !active)
  else $error("kq_issue_chk[%0d]: active in state %s", channel_index, state.name());

  a_active_needs_go :
  assert property ($rose(active) |-> $past(go, Lead + 1) && $past(state) == CH_PRIMED)
  else $error("kq_issue_chk[%0d]: active again without go", channel_index);

  a_start_active :
  assert property (started || run_start |-> active)
  else $error("kq_issue_chk[%0d]: start flag while inactive", channel_index);

  a_run_start_once :
  assert property (run_start |-> $past(go, Lead + 1))
  else $error("kq_issue_chk[%0d]: run start without go", channel_index);

  a_stop_zero :
  assert property (stop && !prime |=> !active)
  else $error("kq_issue_chk[%0d]: active in the stop cycle", channel_index);

  a_halt_zero :
  assert property (kill |=> !active && !on)
  else $error("kq_issue_chk[%0d]: output in the halt cycle", channel_index);

  a_final_zero :
  assert property (state inside {CH_IDLE, CH_DONE, CH_HALTED, CH_STOPPED} |-> !active && !on)
  else $error("kq_issue_chk[%0d]: output in a final state", channel_index);

  a_prime_idle :
  assert property (prime |-> !(state inside {CH_PRIMED, CH_RUNNING, CH_DRAINING}))
  else $error("kq_issue_chk[%0d]: prime to a busy channel", channel_index);

  a_failed_sticky :
  assert property (bar_failed && !prime |=> bar_failed)
  else $error("kq_issue_chk[%0d]: failed flag cleared without START", channel_index);

  a_failed_in_halt_cycle :
  assert property (kill |=> bar_failed)
  else $error("kq_issue_chk[%0d]: failed flag late for the halt cycle", channel_index);

  // ===========================================================================
  // Queue and fetch
  // ===========================================================================

  a_take_not_empty :
  assert property (take |-> !queue_empty)
  else $error("kq_issue_chk[%0d]: queue empty at a decision", channel_index);

  a_pop_not_halt :
  assert property (pop |-> !head_halt)
  else $error("kq_issue_chk[%0d]: halting instruction popped", channel_index);

  a_swap_ready :
  assert property (swap |-> restart && swap_ready)
  else $error("kq_issue_chk[%0d]: swap without restart or ready", channel_index);

  // ===========================================================================
  // Readout announcement and cut
  // ===========================================================================

  a_announce_from_rdo :
  assert property (rdo_announce |-> $past(pop && head_op == OP_RDO))
  else $error("kq_issue_chk[%0d]: announce without an RDO decision", channel_index);

  a_rdo_announced :
  assert property (pop && head_op == OP_RDO |=> rdo_announce)
  else $error("kq_issue_chk[%0d]: RDO decision not announced", channel_index);

  a_announce_lead :
  assert property (rdo_announce |-> ##LAnn started || !active)
  else $error("kq_issue_chk[%0d]: RDO did not start L_ANN after its announcement", channel_index);

  a_no_announce_after_kill :
  assert property (kill |=> !rdo_announce)
  else $error("kq_issue_chk[%0d]: announce in the halt cycle", channel_index);

  a_cut_after_kill :
  assert property (kill |-> ##2 rdo_cut)
  else $error("kq_issue_chk[%0d]: no cut in the cycle after the halt cycle", channel_index);

  a_cut_from_kill :
  assert property (rdo_cut |-> $past(kill, 2))
  else $error("kq_issue_chk[%0d]: cut without a halt or stop", channel_index);

  // ===========================================================================
  // SYNC wait bound
  // ===========================================================================

  logic [TimeoutWidth-1:0] sync_timeout;
  logic [TimeoutWidth-1:0] sync_age;
  logic                    sync_live;

  assign sync_live = trigger_waiting != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sync_timeout <= '0;
      sync_age     <= '0;
    end else begin
      if (pop && head_op == OP_SYNC) begin
        sync_timeout <= timeout_value;
      end
      sync_age <= sync_live ? sync_age + 1'b1 : '0;
    end
  end

  a_sync_bounded :
  assert property (sync_live |-> sync_age < sync_timeout)
  else $error("kq_issue_chk[%0d]: SYNC waits past its timeout", channel_index);

  a_sync_expiry_cycle :
  assert property (sync_expiry |-> sync_age + 1'b1 == sync_timeout)
  else $error("kq_issue_chk[%0d]: SYNC timed out early", channel_index);

  a_sync_broken_marked :
  assert property (sync_broken || sync_refused |-> trigger_broken[trigger])
  else $error("kq_issue_chk[%0d]: SYNC_BROKEN halt on an unmarked line", channel_index);

  a_sync_broken_no_edge :
  assert property (sync_broken |-> !trigger_edge[trigger])
  else $error("kq_issue_chk[%0d]: SYNC_BROKEN halt in the cycle of an edge", channel_index);

  a_sync_broken_halts :
  assert property (sync_live && trigger_broken[trigger] && !trigger_edge[trigger] |-> sync_broken)
  else $error("kq_issue_chk[%0d]: SYNC kept waiting on a broken line", channel_index);

  a_sync_broken_code :
  assert property (sync_broken || sync_refused |=> ##1 err_valid && err_code == ERR_SYNC_BROKEN)
  else $error("kq_issue_chk[%0d]: SYNC_BROKEN halt logged as %0h", channel_index, err_code);

  a_sync_waiting_onehot :
  assert property ($onehot0(trigger_waiting))
  else $error("kq_issue_chk[%0d]: waiting on two triggers", channel_index);

  // ===========================================================================
  // Barrier port
  // ===========================================================================

  logic [TimeoutWidth:0] bar_age;
  logic                  bar_arrived;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bar_age     <= '0;
      bar_arrived <= 1'b0;
    end else if (bar_arrive) begin
      bar_age     <= '0;
      bar_arrived <= 1'b1;
    end else if (!bar_wait) begin
      bar_arrived <= 1'b0;
    end else begin
      bar_age <= bar_age + 1'b1;
    end
  end

  a_arrive_is_start :
  assert property (bar_arrive |-> started && active)
  else $error("kq_issue_chk[%0d]: arrival outside a BAR start cycle", channel_index);

  a_arrive_lead :
  assert property (bar_arrive |-> $past(pop && head_op == OP_BAR, Lead))
  else $error("kq_issue_chk[%0d]: arrival not L_ANN + 1 after the BAR decision", channel_index);

  a_arrive_pulse :
  assert property (bar_arrive |=> !bar_arrive)
  else $error("kq_issue_chk[%0d]: arrival held for two cycles", channel_index);

  a_arrive_stable :
  assert property (bar_wait && !bar_arrive |=> $stable(bar_mask) && $stable(bar_timeout))
  else $error("kq_issue_chk[%0d]: BAR mask or timeout changed while waiting", channel_index);

  a_bar_self :
  assert property (bar_arrive |-> bar_mask[channel_index])
  else $error("kq_issue_chk[%0d]: BAR mask without the channel", channel_index);

  a_bar_answer_waits :
  assert property (bar_release || bar_halt |-> bar_arrived && bar_age >= 1)
  else $error("kq_issue_chk[%0d]: barrier answer before the registered arrival", channel_index);

  // The answer to an arrival in A comes by A + timeout + 2 and a timeout
  // halts in A + timeout + 3.
  a_bar_bounded :
  assert property (bar_arrived && bar_wait |->
      bar_age <= {1'b0, bar_timeout} + (TimeoutWidth + 1)'(1))
  else $error("kq_issue_chk[%0d]: BAR waits past its timeout", channel_index);

  // ===========================================================================
  // Events
  // ===========================================================================

  a_flag_pulse :
  assert property (late_flag_set || invalid_flag_set |=> err_valid &&
      err_code inside {ERR_COND_LATE, ERR_COND_INVALID})
  else $error("kq_issue_chk[%0d]: violation flag without its log event", channel_index);

  a_known :
  assert property (!$isunknown(
      {active, started, state, take, pop, rdo_announce, rdo_cut, bar_arrive, err_valid}
  ))
  else $error("kq_issue_chk[%0d]: unknown control", channel_index);

endmodule

bind kq_issue kq_issue_chk u_kq_issue_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .channel_index   (channel_index),
    .active          (issued.active),
    .started         (issued.start),
    .run_start       (issued.run_start),
    .on              (issued.on),
    .state           (state),
    .go              (start.go),
    .prime           (start.prime),
    .stop            (stop || start.stop),
    .take            (take),
    .pop             (pop),
    .scheduling      (scheduling),
    .queue_empty     (queue_empty),
    .head_op         (head.op),
    .head_halt       (head.halt),
    .head_duration   (head.duration),
    .timeout_value   (timeout_value),
    .kill            (kill),
    .wait_halt       (sync_expiry || sync_broken || bar_member || bar_expiry),
    .line_busy       (line_busy),
    .restart         (restart),
    .swap            (end_swap),
    .swap_ready      (instr.swap_ready),
    .rdo_announce    (rdo.announce),
    .rdo_cut         (rdo.cut),
    .sync_edge       (sync_edge),
    .sync_expiry     (sync_expiry),
    .sync_broken     (sync_broken),
    .sync_refused    (sync_refused),
    .trigger_edge    (trig.edge_seen),
    .trigger_broken  (trig.broken),
    .trigger         (trigger),
    .trigger_waiting (trig.waiting),
    .bar_wait        (bar_wait),
    .bar_arrive      (bar.arrive),
    .bar_mask        (bar.mask),
    .bar_timeout     (bar.timeout),
    .bar_release     (bar_release),
    .bar_halt        (bar_member || bar_expiry),
    .bar_failed      (failed),
    .err_valid       (err.valid),
    .err_code        (err.code),
    .late_flag_set   (late_flag_set),
    .invalid_flag_set(invalid_flag_set)
);
