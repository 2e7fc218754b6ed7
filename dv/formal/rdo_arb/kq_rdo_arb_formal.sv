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
    end
  end

  // ===========================================================================
  // Cover
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (announce[0] && announce[1] && u_dut.accept[1] && !u_dut.accept[0]);
      cover (start == '1 && rejected != '0);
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
