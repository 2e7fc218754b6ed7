// =============================================================================
// kq_rdo_arb_formal.sv : ownership and priority proof of kq_rdo_arb
// =============================================================================

module kq_rdo_arb_formal
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [   NumChannels-1:0] announce,
    input logic [   NumChannels-1:0] input_sel,
    input logic [ResultBitWidth-1:0] result_bit [  NumChannels],
    input logic [  DiscSetWidth-1:0] disc_set   [  NumChannels],
    input logic [               3:0] window_low [  NumChannels],
    input logic [   NumChannels-1:0] cut,
    input logic [     NumInputs-1:0] busy_ahead,
    input logic [     NumInputs-1:0] update_mode,
    input logic [     NumInputs-1:0] in_reset,
    input logic [      TagWidth-1:0] tag        [NumResultBits]
);

  localparam int StartDelay = 3;

  logic      [   WindowWidth-1:0] window      [NumChannels];
  logic      [ NumResultBits-1:0] own_ahead;
  logic      [ NumResultBits-1:0] own_soon;
  logic      [     NumInputs-1:0] start;
  logic      [ResultBitWidth-1:0] start_bit   [  NumInputs];
  logic      [  DiscSetWidth-1:0] start_disc  [  NumInputs];
  logic      [   WindowWidth-1:0] start_window[  NumInputs];
  logic      [      TagWidth-1:0] start_tag   [  NumInputs];
  logic      [     NumInputs-1:0] cut_window;
  logic      [     NumInputs-1:0] committed;
  logic      [ NumResultBits-1:0] refuse;
  logic      [   NumChannels-1:0] rejected;
  logic      [   NumChannels-1:0] event_valid;
  err_code_e                      event_code  [NumChannels];
  logic      [ResultBitWidth-1:0] event_bit   [NumChannels];

  for (genvar c = 0; c < NumChannels; c++) begin : g_window
    assign window[c] = WindowWidth'(window_low[c]);
  end

  kq_rdo_arb u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .announce    (announce),
      .input_sel   (input_sel),
      .result_bit  (result_bit),
      .disc_set    (disc_set),
      .window      (window),
      .cut         (cut),
      .busy_ahead  (busy_ahead),
      .update_mode (update_mode),
      .in_reset    (in_reset),
      .tag         (tag),
      .own_ahead   (own_ahead),
      .own_soon    (own_soon),
      .start       (start),
      .start_bit   (start_bit),
      .start_disc  (start_disc),
      .start_window(start_window),
      .start_tag   (start_tag),
      .cut_window  (cut_window),
      .committed   (committed),
      .refuse      (refuse),
      .rejected    (rejected),
      .event_valid (event_valid),
      .event_code  (event_code),
      .event_bit   (event_bit)
  );

  // ===========================================================================
  // Reference priority
  // ===========================================================================

  logic [  NumChannels-1:0] lowest_on_bit;
  logic [  NumChannels-1:0] lowest_on_input;
  logic [NumResultBits-1:0] announced_bits;
  logic [    NumInputs-1:0] accepts_on_input;
  logic [    NumInputs-1:0] accepted_twice;

  always_comb begin
    announced_bits = '0;
    for (int c = 0; c < NumChannels; c++) begin
      lowest_on_bit[c]   = announce[c];
      lowest_on_input[c] = announce[c];
      for (int lower = 0; lower < c; lower++) begin
        if (announce[lower] && result_bit[lower] == result_bit[c]) begin
          lowest_on_bit[c] = 1'b0;
        end
        if (announce[lower] && input_sel[lower] == input_sel[c]) begin
          lowest_on_input[c] = 1'b0;
        end
      end
      announced_bits[result_bit[c]] |= announce[c];
    end

    for (int i = 0; i < NumInputs; i++) begin
      accepts_on_input[i] = 1'b0;
      accepted_twice[i]   = 1'b0;
      for (int c = 0; c < NumChannels; c++) begin
        if (u_dut.accept[c] && int'(input_sel[c]) == i) begin
          accepted_twice[i]   = accepted_twice[i] || accepts_on_input[i];
          accepts_on_input[i] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Announcements on their way to the start cycle
  // ===========================================================================

  // Stage n holds the announcement of n cycles ago, and kill[n][m] says
  // whether its window was cut by the end of cycle m after the announcement.
  // An announcement not rejected in the start cycle is granted.
  localparam int Track = StartDelay + StartDelay;

  logic [NumChannels-1:0] sent_valid[1:Track];
  logic [NumChannels-1:0] sent_input[1:Track];
  logic [ResultBitWidth-1:0] sent_bit[1:StartDelay][NumChannels];
  logic [DiscSetWidth-1:0] sent_disc[1:StartDelay][NumChannels];
  logic [3:0] sent_window[1:StartDelay][NumChannels];
  logic [NumChannels-1:0] sent_first[1:StartDelay];
  logic [TagWidth-1:0] sent_tag[2:StartDelay][NumChannels];
  logic [NumChannels-1:0] granted[StartDelay:Track];

  logic [Track:1][NumChannels-1:0][StartDelay-1:0] kill;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int n = 1; n <= Track; n++) begin
        sent_valid[n] <= '0;
      end
      for (int n = StartDelay + 1; n <= Track; n++) begin
        granted[n] <= '0;
      end
    end else begin
      sent_valid[1] <= announce;
      for (int n = 2; n <= Track; n++) begin
        sent_valid[n] <= sent_valid[n-1];
      end
      for (int n = StartDelay + 1; n <= Track; n++) begin
        granted[n] <= granted[n-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    sent_input[1]  <= input_sel;
    sent_bit[1]    <= result_bit;
    sent_disc[1]   <= disc_set;
    sent_window[1] <= window_low;
    sent_first[1]  <= lowest_on_bit & lowest_on_input;
    for (int n = 2; n <= Track; n++) begin
      sent_input[n] <= sent_input[n-1];
      kill[n]       <= kill[n-1];
    end
    for (int n = 2; n <= StartDelay; n++) begin
      sent_bit[n]    <= sent_bit[n-1];
      sent_disc[n]   <= sent_disc[n-1];
      sent_window[n] <= sent_window[n-1];
      sent_first[n]  <= sent_first[n-1];
    end
    for (int n = 3; n <= StartDelay; n++) begin
      sent_tag[n] <= sent_tag[n-1];
    end
    for (int c = 0; c < NumChannels; c++) begin
      kill[1][c] <= StartDelay'(cut[c]);
      for (int n = 2; n <= StartDelay; n++) begin
        kill[n][c][n-1] <= kill[n-1][c][n-2] || cut[c] || in_reset[sent_input[n-1][c]];
      end
      // the tag is read in the cycle after the announcement
      sent_tag[2][c] <= tag[sent_bit[1][c]] + 1'b1;
    end
  end

  // grants per input in the start cycle
  logic [NumInputs-1:0] start_granted;
  logic [NumInputs-1:0] granted_twice;

  assign granted[StartDelay] = sent_valid[StartDelay] & ~rejected;

  always_comb begin
    start_granted = '0;
    granted_twice = '0;
    for (int c = 0; c < NumChannels; c++) begin
      if (granted[StartDelay][c]) begin
        granted_twice[sent_input[StartDelay][c]] |= start_granted[sent_input[StartDelay][c]];
        start_granted[sent_input[StartDelay][c]] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [NumChannels-1:0] rejected_due[StartDelay];
  logic [NumInputs-1:0] accepted_due[StartDelay];
  logic [NumInputs-1:0] accepted_any;
  logic [NumResultBits-1:0] announced_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int n = 0; n < StartDelay; n++) begin
        rejected_due[n] <= '0;
        accepted_due[n] <= '0;
      end
      announced_last <= '0;
    end else begin
      rejected_due[0] <= announce & ~u_dut.accept;
      accepted_due[0] <= accepts_on_input;
      for (int n = 1; n < StartDelay; n++) begin
        rejected_due[n] <= rejected_due[n-1];
        accepted_due[n] <= accepted_due[n-1];
      end
      announced_last <= announced_bits;
    end
  end

  always_comb begin
    accepted_any = '0;
    for (int n = 0; n < StartDelay; n++) begin
      accepted_any |= accepted_due[n];
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < NumChannels; c++) begin
        // the lowest announcer of a bit owns it, and no one else does
        assert (u_dut.owner[c] == lowest_on_bit[c]);

        // an accepted window has the lowest announcer of its input and bit
        if (u_dut.accept[c]) begin
          assert (lowest_on_input[c] && lowest_on_bit[c]);
        end
      end

      assert (accepted_twice == '0);
      assert (own_ahead == announced_last);
      assert (rejected == rejected_due[StartDelay-1]);

      // every accepted RDO marks its input from S-2 to S
      assert (committed == accepted_any);

      // a window reaches the readout with the fields of its own request
      for (int c = 0; c < NumChannels; c++) begin
        if (granted[StartDelay][c]) begin
          assert (sent_first[StartDelay][c]);
          if (kill[StartDelay][c][StartDelay-1]) begin
            assert (!start[sent_input[StartDelay][c]]);
            assert (event_valid[c] && event_code[c] == ERR_RDO_CUT &&
                    event_bit[c] == sent_bit[StartDelay][c]);
          end else begin
            assert (start[sent_input[StartDelay][c]]);
            assert (start_bit[sent_input[StartDelay][c]] == sent_bit[StartDelay][c]);
            assert (start_disc[sent_input[StartDelay][c]] == sent_disc[StartDelay][c]);
            assert (start_window[sent_input[StartDelay][c]] ==
                    WindowWidth'(sent_window[StartDelay][c]));
            assert (start_tag[sent_input[StartDelay][c]] == sent_tag[StartDelay][c]);
          end
        end
      end

      // one grant per input, and no start without one
      assert (granted_twice == '0);
      for (int i = 0; i < NumInputs; i++) begin
        if (start[i]) begin
          assert (start_granted[i]);
        end
      end

      // no grant on an input while an earlier window on it is uncut
      for (int c = 0; c < NumChannels; c++) begin
        for (int later = 0; later < NumChannels; later++) begin
          for (int k = 1; k <= StartDelay; k++) begin
            if (granted[Track][c] && granted[Track-k][later] &&
                sent_input[Track-k][later] == sent_input[Track][c]) begin
              assert (kill[Track][c][k-1]);
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Cover
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (announce[0] && announce[1] && u_dut.accept[1] && !u_dut.accept[0]);
      cover (start == '1 && rejected != '0);
      cover (granted[StartDelay][2] && kill[StartDelay][2] == 3'b100 && start != '0);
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
