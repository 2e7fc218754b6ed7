// =============================================================================
// kq_rdo_arb_chk.sv : bound assertions for kq_rdo_arb
// =============================================================================

module kq_rdo_arb_chk
  import kq_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic      [   NumChannels-1:0] announce,
    input logic      [   NumChannels-1:0] input_sel,
    input logic      [ResultBitWidth-1:0] result_bit  [  NumChannels],
    input logic      [  DiscSetWidth-1:0] disc_set    [  NumChannels],
    input logic      [   WindowWidth-1:0] window      [  NumChannels],
    input logic      [   NumChannels-1:0] cut,
    input logic      [     NumInputs-1:0] in_reset,
    input logic      [      TagWidth-1:0] tag         [NumResultBits],
    input logic      [     NumInputs-1:0] start,
    input logic      [ResultBitWidth-1:0] start_bit   [    NumInputs],
    input logic      [  DiscSetWidth-1:0] start_disc  [    NumInputs],
    input logic      [   WindowWidth-1:0] start_window[    NumInputs],
    input logic      [      TagWidth-1:0] start_tag   [    NumInputs],
    input logic      [   NumChannels-1:0] rejected,
    input logic      [   NumChannels-1:0] event_valid,
    input err_code_e                      event_code  [  NumChannels],
    input logic      [ResultBitWidth-1:0] event_bit   [  NumChannels]
);

  localparam int StartDelay = 3;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Announcements on their way to the start cycle
  // ===========================================================================

  // Stage n holds the announcement of n cycles ago, and cut_by[n][m] says
  // whether its window was cut by the end of cycle m after it. A window is
  // cut by a cut of its channel from its announcement on, or by a readout
  // reset of its input in the two cycles after.
  localparam int Track = StartDelay + StartDelay;

  logic [NumChannels-1:0] sent_valid[1:Track];
  logic [NumChannels-1:0] sent_input[1:Track];
  logic [ResultBitWidth-1:0] sent_bit[1:StartDelay][NumChannels];
  logic [DiscSetWidth-1:0] sent_disc[1:StartDelay][NumChannels];
  logic [WindowWidth-1:0] sent_window[1:StartDelay][NumChannels];
  logic [TagWidth-1:0] sent_tag[2:StartDelay][NumChannels];
  logic [NumChannels-1:0] granted[StartDelay:Track];
  logic [Track:1][NumChannels-1:0][StartDelay-1:0] cut_by;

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
    sent_window[1] <= window;
    for (int n = 2; n <= Track; n++) begin
      sent_input[n] <= sent_input[n-1];
      cut_by[n]     <= cut_by[n-1];
    end
    for (int n = 2; n <= StartDelay; n++) begin
      sent_bit[n]    <= sent_bit[n-1];
      sent_disc[n]   <= sent_disc[n-1];
      sent_window[n] <= sent_window[n-1];
    end
    for (int n = 3; n <= StartDelay; n++) begin
      sent_tag[n] <= sent_tag[n-1];
    end
    for (int c = 0; c < NumChannels; c++) begin
      cut_by[1][c] <= StartDelay'(cut[c]);
      for (int n = 2; n <= StartDelay; n++) begin
        cut_by[n][c][n-1] <= cut_by[n-1][c][n-2] || cut[c] || in_reset[sent_input[n-1][c]];
      end
      sent_tag[2][c] <= tag[sent_bit[1][c]] + 1'b1;
    end
  end

  // ===========================================================================
  // Grants in the start cycle
  // ===========================================================================

  logic [NumInputs-1:0] granted_input;
  logic [NumInputs-1:0] granted_twice;

  assign granted[StartDelay] = sent_valid[StartDelay] & ~rejected;

  always_comb begin
    granted_input = '0;
    granted_twice = '0;
    for (int c = 0; c < NumChannels; c++) begin
      if (granted[StartDelay][c]) begin
        granted_twice[sent_input[StartDelay][c]] |= granted_input[sent_input[StartDelay][c]];
        granted_input[sent_input[StartDelay][c]] = 1'b1;
      end
    end
  end

  a_one_grant_per_input :
  assert property (granted_twice == '0)
  else $error("kq_rdo_arb_chk: two windows granted on one input (%b)", granted_twice);

  a_start_granted :
  assert property ((start & ~granted_input) == '0)
  else $error("kq_rdo_arb_chk: window started without a grant (%b)", start);

  // ===========================================================================
  // Granted windows
  // ===========================================================================

  for (genvar c = 0; c < NumChannels; c++) begin : g_channel
    logic                  sel;
    logic                  killed;
    logic                  fields_kept;
    logic [StartDelay-1:0] overlap;

    assign sel = sent_input[StartDelay][c];
    assign killed = cut_by[StartDelay][c][StartDelay-1];
    assign fields_kept = start[sel] && start_bit[sel] == sent_bit[StartDelay][c] &&
        start_disc[sel] == sent_disc[StartDelay][c] &&
        start_window[sel] == sent_window[StartDelay][c] &&
        start_tag[sel] == sent_tag[StartDelay][c];

    // a later grant on the input while this window was on its way and uncut
    always_comb begin
      overlap = '0;
      for (int k = 1; k <= StartDelay; k++) begin
        for (int later = 0; later < NumChannels; later++) begin
          overlap[k-1] |= granted[Track][c] && granted[Track-k][later] &&
              sent_input[Track-k][later] == sent_input[Track][c] && !cut_by[Track][c][k-1];
        end
      end
    end

    a_window_fields :
    assert property (granted[StartDelay][c] && !killed |-> fields_kept)
    else $error("kq_rdo_arb_chk: window of channel %0d reached the readout changed", c);

    a_window_cut :
    assert property (granted[StartDelay][c] && killed |->
        !start[sel] && event_valid[c] && event_code[c] == ERR_RDO_CUT &&
        event_bit[c] == sent_bit[StartDelay][c])
    else $error("kq_rdo_arb_chk: cut window of channel %0d not refused", c);

    a_input_held :
    assert property (overlap == '0)
    else $error("kq_rdo_arb_chk: input of channel %0d granted again while its window runs", c);
  end

endmodule

bind kq_rdo_arb kq_rdo_arb_chk u_kq_rdo_arb_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .announce    (announce),
    .input_sel   (input_sel),
    .result_bit  (result_bit),
    .disc_set    (disc_set),
    .window      (window),
    .cut         (cut),
    .in_reset    (in_reset),
    .tag         (tag),
    .start       (start),
    .start_bit   (start_bit),
    .start_disc  (start_disc),
    .start_window(start_window),
    .start_tag   (start_tag),
    .rejected    (rejected),
    .event_valid (event_valid),
    .event_code  (event_code),
    .event_bit   (event_bit)
);
