// =============================================================================
// kq_barrier.sv : cross-channel barrier with timeouts
// =============================================================================

module kq_barrier
  import kq_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          kq_bar_if.barrier bars [NumChannels]
);

  typedef logic [NumChannels-1:0] mask_t;

  // ===========================================================================
  // Port bundles
  // ===========================================================================

  mask_t                                     arrive;
  mask_t                                     failed;
  mask_t [NumChannels-1:0]                   arrive_mask;
  logic  [NumChannels-1:0][TimeoutWidth-1:0] arrive_timeout;
  mask_t                                     release_go;
  mask_t                                     timed_out;
  mask_t                                     member_failed;

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_port
    assign arrive[channel]             = bars[channel].arrive;
    assign failed[channel]             = bars[channel].failed;
    assign arrive_mask[channel]        = bars[channel].mask;
    assign arrive_timeout[channel]     = bars[channel].timeout;
    assign bars[channel].release_go    = release_go[channel];
    assign bars[channel].timed_out     = timed_out[channel];
    assign bars[channel].member_failed = member_failed[channel];
  end

  // ===========================================================================
  // Waiting channels
  // ===========================================================================

  mask_t                                     waiting;
  mask_t [NumChannels-1:0]                   waiting_mask;
  logic  [NumChannels-1:0][TimeoutWidth-1:0] remaining;
  mask_t                                     expiring;

  // ===========================================================================
  // Evaluation
  // ===========================================================================

  // Every decision describes the next cycle, because the channels register
  // their control word. An arrival is announced in the cycle before its BAR
  // starts, so a barrier whose last member arrives in cycle X is resolved in
  // X-1 and beats a timeout in X. The outputs are combinational from the
  // arrivals of the same cycle, which makes this the longest path between
  // channels.
  mask_t                                     present;
  mask_t [NumChannels-1:0]                   group;

  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      present[channel] = (waiting[channel] && !failed[channel]) || arrive[channel];
      group[channel]   = arrive[channel] ? arrive_mask[channel] : waiting_mask[channel];
    end

    for (int channel = 0; channel < NumChannels; channel++) begin
      release_go[channel] = present[channel];
      for (int member = 0; member < NumChannels; member++) begin
        if (group[channel][member] && !(present[member] && (group[member] == group[channel]))) begin
          release_go[channel] = 1'b0;
        end
      end

      // a failed member outranks a timeout in the same cycle
      member_failed[channel] = waiting[channel] && ((waiting_mask[channel] & failed) != '0);
      timed_out[channel] = waiting[channel] && expiring[channel] && !release_go[channel] &&
          !member_failed[channel];
    end
  end

  // ===========================================================================
  // Arrival flags and timeout counters
  // ===========================================================================

  // remaining = halt cycle minus the current cycle, as in the issue engine
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting      <= '0;
      waiting_mask <= '0;
      remaining    <= '0;
      expiring     <= '0;
    end else begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        waiting[channel] <= present[channel] && !release_go[channel] &&
            !timed_out[channel] && !member_failed[channel];

        if (arrive[channel]) begin
          waiting_mask[channel] <= arrive_mask[channel];
          remaining[channel]    <= arrive_timeout[channel];
          expiring[channel]     <= (arrive_timeout[channel] == TimeoutWidth'(1));
        end else if (waiting[channel]) begin
          remaining[channel] <= remaining[channel] - 1'b1;
          expiring[channel]  <= (remaining[channel] == TimeoutWidth'(2));
        end
      end
    end
  end

endmodule
