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
  // Registered arrivals
  // ===========================================================================

  mask_t                                     arrived;
  mask_t                                     member_down;
  mask_t [NumChannels-1:0]                   arrived_mask;
  logic  [NumChannels-1:0][TimeoutWidth-1:0] arrived_timeout;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived         <= '0;
      member_down     <= '0;
      arrived_mask    <= '0;
      arrived_timeout <= '0;
    end else begin
      arrived     <= arrive;
      member_down <= failed;
      for (int channel = 0; channel < NumChannels; channel++) begin
        if (arrive[channel]) begin
          arrived_mask[channel]    <= arrive_mask[channel];
          arrived_timeout[channel] <= arrive_timeout[channel];
        end
      end
    end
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

  // Every decision here is for the cycle before, in which the registered
  // arrivals and failure flags were seen at the ports.
  mask_t                                     present;
  mask_t [NumChannels-1:0]                   group;
  mask_t                                     complete;
  mask_t                                     expired;
  mask_t                                     stranded;

  always_comb begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      present[channel] = (waiting[channel] || arrived[channel]) && !member_down[channel];
      group[channel]   = arrived[channel] ? arrived_mask[channel] : waiting_mask[channel];
    end

    for (int channel = 0; channel < NumChannels; channel++) begin
      complete[channel] = present[channel];
      for (int member = 0; member < NumChannels; member++) begin
        if (group[channel][member] && !(present[member] && (group[member] == group[channel]))) begin
          complete[channel] = 1'b0;
        end
      end

      // a failed member outranks a timeout in the same cycle
      stranded[channel] = (waiting[channel] || arrived[channel]) &&
          ((group[channel] & member_down) != '0);
      expired[channel] = waiting[channel] && expiring[channel] && !complete[channel] &&
          !stranded[channel];
    end
  end

  // ===========================================================================
  // Arrival flags and timeout counters
  // ===========================================================================

  // remaining = decision cycle of the timeout minus the current cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting      <= '0;
      waiting_mask <= '0;
      remaining    <= '0;
      expiring     <= '0;
    end else begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        waiting[channel] <= present[channel] && !complete[channel] && !expired[channel] &&
            !stranded[channel];

        if (arrived[channel]) begin
          waiting_mask[channel] <= arrived_mask[channel];
          remaining[channel]    <= arrived_timeout[channel];
          expiring[channel]     <= (arrived_timeout[channel] == TimeoutWidth'(1));
        end else if (waiting[channel]) begin
          remaining[channel] <= remaining[channel] - 1'b1;
          expiring[channel]  <= (remaining[channel] == TimeoutWidth'(2));
        end
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_go    <= '0;
      timed_out     <= '0;
      member_failed <= '0;
    end else begin
      release_go    <= complete;
      timed_out     <= expired;
      member_failed <= stranded;
    end
  end

endmodule
