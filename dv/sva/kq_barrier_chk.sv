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
    input logic [NumChannels-1:0]                   release_go,
    input logic [NumChannels-1:0]                   timed_out,
    input logic [NumChannels-1:0]                   member_failed
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Reference view of the waiting channels
  // ===========================================================================

  logic [NumChannels-1:0]                   waiting;
  logic [NumChannels-1:0][ NumChannels-1:0] mask;
  logic [NumChannels-1:0][TimeoutWidth-1:0] timeout;
  logic [NumChannels-1:0][TimeoutWidth-1:0] age;
  logic [NumChannels-1:0][ NumChannels-1:0] group;
  logic [NumChannels-1:0]                   present;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
      mask    <= '0;
      timeout <= '0;
      age     <= '0;
    end else begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        if (arrive[channel]) begin
          waiting[channel] <= 1'b1;
          mask[channel]    <= arrive_mask[channel];
          timeout[channel] <= arrive_timeout[channel];
          age[channel]     <= '0;
        end else begin
          age[channel] <= age[channel] + 1'b1;
        end
        if (release_go[channel] || timed_out[channel] || member_failed[channel] ||
            failed[channel]) begin
          waiting[channel] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      group[channel]   = arrive[channel] ? arrive_mask[channel] : mask[channel];
      present[channel] = arrive[channel] || (waiting[channel] && !failed[channel]);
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
        if (group[channel][member]) begin
          members_released &= release_go[member];
          members_present &= present[member] && (group[member] == group[channel]);
        end
      end
    end

    a_release_all :
    assert property (release_go[channel] |-> members_released)
    else $error("kq_barrier_chk: release of channel %0d misses a member", channel);

    a_release_complete :
    assert property (present[channel] && members_present |-> release_go[channel])
    else $error("kq_barrier_chk: complete barrier of channel %0d not released", channel);

    a_release_waiting :
    assert property (release_go[channel] |-> present[channel])
    else $error("kq_barrier_chk: release of channel %0d that does not wait", channel);

    a_release_or_halt :
    assert property (!(release_go[channel] && (timed_out[channel] || member_failed[channel])))
    else $error("kq_barrier_chk: release and halt of channel %0d in one cycle", channel);

    a_halt_waiting :
    assert property (timed_out[channel] || member_failed[channel] |-> waiting[channel])
    else $error("kq_barrier_chk: halt of channel %0d that does not wait", channel);

    a_timeout_cycle :
    assert property (timed_out[channel] |-> age[channel] + 1'b1 == timeout[channel])
    else
      $error(
          "kq_barrier_chk: channel %0d timed out after %0d of %0d cycles",
          channel,
          age[channel] + 1'b1,
          timeout[channel]
      );

    a_timeout_not_missed :
    assert property (waiting[channel] && !failed[channel] &&
        age[channel] + 1'b1 == timeout[channel] && !release_go[channel] |->
        timed_out[channel] || member_failed[channel])
    else $error("kq_barrier_chk: timeout of channel %0d missed", channel);

    a_member_failed :
    assert property (waiting[channel] && !failed[channel] && (mask[channel] & failed) != '0 |->
        member_failed[channel])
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
    .release_go    (release_go),
    .timed_out     (timed_out),
    .member_failed (member_failed)
);
