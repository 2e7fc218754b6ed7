// =============================================================================
// kq_barrier_formal.sv : release and timeout proof of kq_barrier
// =============================================================================

module kq_barrier_formal
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NumChannels-1:0]                  arrive,
    input logic [NumChannels-1:0][NumChannels-1:0] mask,
    input logic [NumChannels-1:0][            2:0] timeout_low,
    input logic [NumChannels-1:0]                  failed
);

  localparam int AgeWidth = 4;
  localparam int Outcome = 2;

  logic [NumChannels-1:0] release_go;
  logic [NumChannels-1:0] timed_out;
  logic [NumChannels-1:0] member_failed;

  kq_bar_if bars[NumChannels] ();

  for (genvar c = 0; c < NumChannels; c++) begin : g_port
    assign bars[c].arrive   = arrive[c];
    assign bars[c].mask     = mask[c];
    assign bars[c].timeout  = TimeoutWidth'(timeout_low[c]);
    assign bars[c].failed   = failed[c];
    assign release_go[c]    = bars[c].release_go;
    assign timed_out[c]     = bars[c].timed_out;
    assign member_failed[c] = bars[c].member_failed;
  end

  kq_barrier u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .bars (bars)
  );

  // ===========================================================================
  // Waiting channels
  // ===========================================================================

  logic [NumChannels-1:0]                  pending;
  logic [NumChannels-1:0]                  excused;
  logic [NumChannels-1:0][            1:0] quiet;
  logic [NumChannels-1:0]                  outcome;
  logic [NumChannels-1:0][NumChannels-1:0] member_mask;
  logic [NumChannels-1:0][            2:0] limit;
  logic [NumChannels-1:0][   AgeWidth-1:0] age;
  logic [NumChannels-1:0]                  struck;
  logic [NumChannels-1:0]                  struck_last;
  logic [NumChannels-1:0]                  struck_due;

  assign outcome = release_go | timed_out | member_failed;

  // a member is halted while the channel waits or in its arrival cycle
  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      struck[c] = arrive[c] ? (mask[c] & failed) != '0 :
          pending[c] && !outcome[c] && (member_mask[c] & failed) != '0;
    end
  end

  // A channel that halts or stops while it waits needs no answer, though a
  // release already decided can still reach it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending     <= '0;
      excused     <= '0;
      quiet       <= '1;
      struck_last <= '0;
      struck_due  <= '0;
    end else begin
      struck_last <= struck;
      struck_due  <= struck_last & ~outcome;
      for (int c = 0; c < NumChannels; c++) begin
        quiet[c] <= failed[c] ? 2'd0 : (quiet[c] == 2'd3 ? 2'd3 : quiet[c] + 1'b1);
        if (arrive[c]) begin
          pending[c]     <= 1'b1;
          excused[c]     <= failed[c];
          member_mask[c] <= mask[c];
          limit[c]       <= timeout_low[c];
          age[c]         <= AgeWidth'(1);
        end else begin
          if (outcome[c]) begin
            pending[c] <= 1'b0;
          end
          if (failed[c]) begin
            excused[c] <= 1'b1;
          end
          if (age[c] != '1) begin
            age[c] <= age[c] + 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Issue side
  // ===========================================================================

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      // A halted channel needs a new start before its next BAR, though it can
      // halt in the cycle in which the BAR starts.
      if (arrive[c]) begin
        assume (!pending[c] || excused[c]);
        assume (quiet[c] == 2'd3);
        assume (mask[c][c]);
        assume (timeout_low[c] != '0);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < NumChannels; c++) begin
        // all members go in the same cycle
        if (release_go[c]) begin
          assert (pending[c]);
          for (int m = 0; m < NumChannels; m++) begin
            if (member_mask[c][m]) begin
              assert (release_go[m]);
            end
          end
        end

        // answered within the timeout, and a timeout only at its end
        if (pending[c] && !excused[c] && !failed[c]) begin
          assert (age[c] <= AgeWidth'(limit[c]) + AgeWidth'(Outcome));
        end
        if (timed_out[c]) begin
          assert (pending[c] && age[c] == AgeWidth'(limit[c]) + AgeWidth'(Outcome));
        end
        assert (!(release_go[c] && (timed_out[c] || member_failed[c])));
        assert (!(timed_out[c] && member_failed[c]));

        // a halted member ends the wait two cycles later, and never in a release
        if (struck_due[c]) begin
          assert (member_failed[c]);
        end
      end
    end
  end

  // ===========================================================================
  // Cover
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (release_go[0] && release_go[5] && release_go[7] && !release_go[1]);
      cover (timed_out[2] && limit[2] == 3'd7);
      cover (member_failed[4] && release_go[3]);
      cover (arrive[1] && failed[1] && pending[6] && member_mask[6][1] && mask[1] == member_mask[6]);
    end
  end

  // reset in the first cycle
  logic past_valid = 1'b0;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  always_comb begin
    if (!past_valid) begin
      assume (!rst_n);
    end
  end

endmodule
