// =============================================================================
// kq_barrier_chk.sv : bound assertions for kq_barrier
// =============================================================================

module kq_barrier_chk
  import kq_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [NumChannels-1:0]                   arrive,
    input logic [NumChannels-1:0]                   failed,
    input logic [NumChannels-1:0][ NumChannels-1:0] arrive_mask,
    input logic [NumChannels-1:0][TimeoutWidth-1:0] arrive_timeout,
    input logic [NumChannels-1:0]                   arrived,
    input logic [NumChannels-1:0]                   member_down,
    input logic [NumChannels-1:0]                   complete,
    input logic [NumChannels-1:0]                   expired,
    input logic [NumChannels-1:0]                   stranded,
    input logic [NumChannels-1:0]                   release_go,
    input logic [NumChannels-1:0]                   timed_out,
    input logic [NumChannels-1:0]                   member_failed
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Registered boundary
  // ===========================================================================

  a_arrivals_registered :
  assert property (##1 arrived == $past(arrive) && member_down == $past(failed))
  else $error("kq_barrier_chk: arrivals or failure flags not taken from a flop");

  a_outputs_registered :
  assert property (##1 release_go == $past(
      complete
  ) && timed_out == $past(
      expired
  ) && member_failed == $past(
      stranded
  ))
  else $error("kq_barrier_chk: release or halt not driven from a flop");

  // ===========================================================================
  // Reference view of the waiting channels
  // ===========================================================================

  logic [NumChannels-1:0]                   waiting;
  logic [NumChannels-1:0][ NumChannels-1:0] mask;
  logic [NumChannels-1:0][TimeoutWidth-1:0] timeout;
  logic [NumChannels-1:0][TimeoutWidth-1:0] age;
  logic [NumChannels-1:0][ NumChannels-1:0] arrived_mask;
  logic [NumChannels-1:0][TimeoutWidth-1:0] arrived_timeout;
  logic [NumChannels-1:0][ NumChannels-1:0] group;
  logic [NumChannels-1:0][ NumChannels-1:0] released_group;
  logic [NumChannels-1:0]                   present;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting         <= '0;
      mask            <= '0;
      timeout         <= '0;
      age             <= '0;
      arrived_mask    <= '0;
      arrived_timeout <= '0;
      released_group  <= '0;
    end else begin
      released_group <= group;
      for (int channel = 0; channel < NumChannels; channel++) begin
        if (arrive[channel]) begin
          arrived_mask[channel]    <= arrive_mask[channel];
          arrived_timeout[channel] <= arrive_timeout[channel];
        end
        if (arrived[channel]) begin
          waiting[channel] <= 1'b1;
          mask[channel]    <= arrived_mask[channel];
          timeout[channel] <= arrived_timeout[channel];
          age[channel]     <= '0;
        end else begin
          age[channel] <= age[channel] + 1'b1;
        end
        if (complete[channel] || expired[channel] || stranded[channel] || member_down[channel])
        begin
          waiting[channel] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      group[channel]   = arrived[channel] ? arrived_mask[channel] : mask[channel];
      present[channel] = arrived[channel] || (waiting[channel] && !member_down[channel]);
    end
  end

  // ===========================================================================
  // Halted members seen at the ports
  // ===========================================================================

  // A channel waits from its arrival until its answer. A member halted in
  // that time, or in the arrival cycle, is answered two cycles later.
  logic [NumChannels-1:0]                  answered;
  logic [NumChannels-1:0]                  open_wait;
  logic [NumChannels-1:0][NumChannels-1:0] open_mask;
  logic [NumChannels-1:0]                  struck;

  assign answered = release_go | timed_out | member_failed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_wait <= '0;
      open_mask <= '0;
    end else begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        if (arrive[channel]) begin
          open_wait[channel] <= 1'b1;
          open_mask[channel] <= arrive_mask[channel];
        end else if (answered[channel]) begin
          open_wait[channel] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      struck[channel] = arrive[channel] ? (arrive_mask[channel] & failed) != '0 :
          open_wait[channel] && !answered[channel] && (open_mask[channel] & failed) != '0;
    end
  end

  // ===========================================================================
  // Per channel
  // ===========================================================================

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
    logic members_released;
    logic members_present;

    always_comb begin
      members_released = 1'b1;
      members_present  = 1'b1;
      for (int member = 0; member < NumChannels; member++) begin
        if (released_group[channel][member]) begin
          members_released &= release_go[member];
        end
        if (group[channel][member]) begin
          members_present &= present[member] && (group[member] == group[channel]);
        end
      end
    end

    a_release_all :
    assert property (release_go[channel] |-> members_released)
    else $error("kq_barrier_chk: release of channel %0d misses a member", channel);

    a_release_complete :
    assert property (present[channel] && members_present |=> release_go[channel])
    else $error("kq_barrier_chk: complete barrier of channel %0d not released", channel);

    a_release_waiting :
    assert property (complete[channel] |-> present[channel] && members_present)
    else $error("kq_barrier_chk: release of channel %0d that does not wait", channel);

    a_release_or_halt :
    assert property (!(release_go[channel] && (timed_out[channel] || member_failed[channel])))
    else $error("kq_barrier_chk: release and halt of channel %0d in one cycle", channel);

    a_timeout_waiting :
    assert property (expired[channel] |-> waiting[channel])
    else $error("kq_barrier_chk: timeout of channel %0d that does not wait", channel);

    a_member_waiting :
    assert property (stranded[channel] |-> waiting[channel] || arrived[channel])
    else $error("kq_barrier_chk: member failure of channel %0d that does not wait", channel);

    a_timeout_cycle :
    assert property (expired[channel] |-> age[channel] + 1'b1 == timeout[channel])
    else
      $error(
          "kq_barrier_chk: channel %0d timed out after %0d of %0d cycles",
          channel,
          age[channel] + 1'b1,
          timeout[channel]
      );

    a_timeout_not_missed :
    assert property (waiting[channel] && !member_down[channel] &&
        age[channel] + 1'b1 == timeout[channel] && !complete[channel] |->
        expired[channel] || stranded[channel])
    else $error("kq_barrier_chk: timeout of channel %0d missed", channel);

    a_wait_bounded :
    assert property (waiting[channel] |-> age[channel] < timeout[channel])
    else $error("kq_barrier_chk: channel %0d waits past its timeout", channel);

    a_member_halted_answer :
    assert property (struck[channel] ##1 !answered[channel] |=> member_failed[channel])
    else $error("kq_barrier_chk: halted member of channel %0d not answered in time", channel);

    a_member_failed :
    assert property ((waiting[channel] || arrived[channel]) && !member_down[channel] &&
        (group[channel] & member_down) != '0 |-> stranded[channel])
    else $error("kq_barrier_chk: failed member of channel %0d not reported", channel);
  end

endmodule

bind kq_barrier kq_barrier_chk u_kq_barrier_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .arrive        (arrive),
    .failed        (failed),
    .arrive_mask   (arrive_mask),
    .arrive_timeout(arrive_timeout),
    .arrived       (arrived),
    .member_down   (member_down),
    .complete      (complete),
    .expired       (expired),
    .stranded      (stranded),
    .release_go    (release_go),
    .timed_out     (timed_out),
    .member_failed (member_failed)
);
