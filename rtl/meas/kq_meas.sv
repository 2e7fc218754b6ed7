// =============================================================================
// kq_meas.sv : measurement unit, outcome register and RDO arbitration
// =============================================================================

module kq_meas
  import kq_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          kq_reg_if.slave    regs,
          kq_rdo_if.sink     rdo    [            NumChannels],
          kq_window_if.meas  windows[              NumInputs],
          kq_result_if.sink  results[              NumInputs],
          kq_outcome_if.meas outcome,
          kq_err_if.source   err    [NumChannels + NumInputs]
);

  localparam int StaleLane = NumChannels;
  localparam int CountWidth = RegDataWidth;
  localparam int EventCountWidth = $clog2(NumChannels + 1);

  // register words in the window
  localparam logic [5:0] WordDefault = RegMeasDefault[7:2];
  localparam logic [5:0] WordValid = RegMeasValid[7:2];
  localparam logic [5:0] WordValue = RegMeasValue[7:2];
  localparam logic [5:0] WordInvalid = RegMeasInvalid[7:2];
  localparam logic [5:0] WordPending = RegMeasPending[7:2];
  localparam logic [5:0] WordStale = RegMeasStale[7:2];
  localparam logic [5:0] WordRejected = RegMeasRejected[7:2];

  localparam logic [CountWidth-1:0] CountMax = '1;

  // ===========================================================================
  // Announcements, input state and results
  // ===========================================================================

  logic [   NumChannels-1:0] announce;
  logic [   NumChannels-1:0] input_sel;
  logic [ResultBitWidth-1:0] request_bit    [NumChannels];
  logic [  DiscSetWidth-1:0] request_disc   [NumChannels];
  logic [   WindowWidth-1:0] request_window [NumChannels];
  logic [   NumChannels-1:0] cut;

  logic [     NumInputs-1:0] busy_ahead;
  logic [     NumInputs-1:0] update_mode;
  logic [     NumInputs-1:0] in_reset;

  logic [     NumInputs-1:0] result_valid;
  logic [ResultBitWidth-1:0] result_bit     [  NumInputs];
  logic [     NumInputs-1:0] result_value;
  logic [     NumInputs-1:0] result_invalid;
  logic [      TagWidth-1:0] result_tag     [  NumInputs];

  for (genvar c = 0; c < NumChannels; c++) begin : g_request
    assign announce[c]       = rdo[c].announce;
    assign input_sel[c]      = rdo[c].input_sel;
    assign request_bit[c]    = rdo[c].result_bit;
    assign request_disc[c]   = rdo[c].disc_set;
    assign request_window[c] = rdo[c].window;
    assign cut[c]            = rdo[c].cut;
  end

  for (genvar i = 0; i < NumInputs; i++) begin : g_input
    assign busy_ahead[i]     = windows[i].busy_ahead;
    assign update_mode[i]    = windows[i].update_mode;
    assign in_reset[i]       = windows[i].in_reset;
    assign result_valid[i]   = results[i].valid;
    assign result_bit[i]     = results[i].result_bit;
    assign result_value[i]   = results[i].value;
    assign result_invalid[i] = results[i].invalid;
    assign result_tag[i]     = results[i].tag;
  end

  // The sums belong to the statistics and capture. Window matching is done by
  // the crossbar and WSTRB errors by the host port.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumInputs-1:0] sum_parity;
  logic                 unused_signals;

  for (genvar i = 0; i < NumInputs; i++) begin : g_sum
    assign sum_parity[i] = ^{results[i].sum_i, results[i].sum_q};
  end
  assign unused_signals = ^{sum_parity, regs.addr, regs.wstrb};
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Arbitration and schedule
  // ===========================================================================

  logic      [ NumResultBits-1:0] own_ahead;
  logic      [ NumResultBits-1:0] own_soon;
  logic      [ NumResultBits-1:0] refuse;
  logic      [      TagWidth-1:0] tag          [NumResultBits];
  logic      [     NumInputs-1:0] window_start;
  logic      [ResultBitWidth-1:0] window_bit   [    NumInputs];
  logic      [  DiscSetWidth-1:0] window_disc  [    NumInputs];
  logic      [   WindowWidth-1:0] window_length[    NumInputs];
  logic      [      TagWidth-1:0] window_tag   [    NumInputs];
  logic      [     NumInputs-1:0] window_cut;
  logic      [     NumInputs-1:0] window_committed;
  logic      [   NumChannels-1:0] rejected;
  logic      [   NumChannels-1:0] event_valid;
  err_code_e                      event_code   [  NumChannels];
  logic      [ResultBitWidth-1:0] event_bit    [  NumChannels];

  kq_rdo_arb u_rdo_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .announce    (announce),
      .input_sel   (input_sel),
      .result_bit  (request_bit),
      .disc_set    (request_disc),
      .window      (request_window),
      .cut         (cut),
      .busy_ahead  (busy_ahead),
      .update_mode (update_mode),
      .in_reset    (in_reset),
      .tag         (tag),
      .own_ahead   (own_ahead),
      .own_soon    (own_soon),
      .start       (window_start),
      .start_bit   (window_bit),
      .start_disc  (window_disc),
      .start_window(window_length),
      .start_tag   (window_tag),
      .cut_window  (window_cut),
      .committed   (window_committed),
      .refuse      (refuse),
      .rejected    (rejected),
      .event_valid (event_valid),
      .event_code  (event_code),
      .event_bit   (event_bit)
  );

  for (genvar i = 0; i < NumInputs; i++) begin : g_window
    assign windows[i].start      = window_start[i];
    assign windows[i].result_bit = window_bit[i];
    assign windows[i].disc_set   = window_disc[i];
    assign windows[i].window     = window_length[i];
    assign windows[i].tag        = window_tag[i];
    assign windows[i].cut        = window_cut[i];
    assign windows[i].committed  = window_committed[i];
  end

  // ===========================================================================
  // Outcome register and view
  // ===========================================================================

  logic [NumInputs-1:0] stale;
  logic [NumResultBits-1:0] valid;
  logic [NumResultBits-1:0] value;
  logic [NumResultBits-1:0] invalid;
  logic [NumResultBits-1:0] pending;
  logic [NumResultBits-1:0] default_value;
  logic [NumResultBits-1:0] default_next;

  kq_outcome u_outcome (
      .clk           (clk),
      .rst_n         (rst_n),
      .own_ahead     (own_ahead),
      .own_soon      (own_soon),
      .refuse        (refuse),
      .result_valid  (result_valid),
      .result_bit    (result_bit),
      .result_value  (result_value),
      .result_invalid(result_invalid),
      .result_tag    (result_tag),
      .tag           (tag),
      .stale         (stale),
      .view_valid    (outcome.valid),
      .view_value    (outcome.value),
      .view_invalid  (outcome.invalid),
      .view_pending  (outcome.pending),
      .view_delivered(outcome.delivered),
      .valid         (valid),
      .value         (value),
      .invalid       (invalid),
      .pending       (pending)
  );

  // The default register drives the view directly, so its bits leave a flop
  // and reach the decisions one cycle after the rest of the view.
  assign outcome.default_value = default_value;

  // ===========================================================================
  // Register decode
  // ===========================================================================

  logic [             5:0] word;
  logic                    decoded;
  logic                    write_request;
  logic                    stale_clear;
  logic                    rejected_clear;
  logic [RegDataWidth-1:0] read_value;
  logic [  CountWidth-1:0] stale_count;
  logic [  CountWidth-1:0] rejected_count;

  assign word = regs.addr[7:2];
  assign write_request = regs.valid && regs.write;
  assign stale_clear = write_request && (word == WordStale);
  assign rejected_clear = write_request && (word == WordRejected);

  always_comb begin
    decoded    = regs.valid;
    read_value = '0;
    case (word)
      WordDefault:  read_value = default_value;
      WordValid:    read_value = valid;
      WordValue:    read_value = value;
      WordInvalid:  read_value = invalid;
      WordPending:  read_value = pending;
      WordStale:    read_value = stale_count;
      WordRejected: read_value = rejected_count;
      default:      decoded = 1'b0;
    endcase
  end

  assign default_next = (write_request && (word == WordDefault)) ?
      regs.wdata[NumResultBits-1:0] : default_value;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      default_value <= '0;
    end else begin
      default_value <= default_next;
    end
  end

  // Nothing in this window is locked, so a write is never refused.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.ack        <= 1'b0;
      regs.error      <= 1'b0;
      regs.error_code <= ERR_NONE;
      regs.rdata      <= '0;
    end else begin
      regs.ack        <= decoded;
      regs.error      <= 1'b0;
      regs.error_code <= ERR_NONE;
      regs.rdata      <= (decoded && !regs.write) ? read_value : '0;
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_count    <= '0;
      rejected_count <= '0;
    end else begin
      stale_count <= add_events(stale_count, stale_clear, EventCountWidth'($countones(stale)));
      rejected_count <= add_events(
          rejected_count, rejected_clear, EventCountWidth'($countones(rejected))
      );
    end
  end

  function automatic logic [CountWidth-1:0] add_events(logic [CountWidth-1:0] count, logic clear,
                                                       logic [EventCountWidth-1:0] increment);
    logic [CountWidth:0] sum;
    sum = {1'b0, clear ? '0 : count} + (CountWidth + 1)'(increment);
    return sum[CountWidth] ? CountMax : sum[CountWidth-1:0];
  endfunction

  // ===========================================================================
  // Error lanes
  // ===========================================================================

  // Each channel has its own lane for rejected and cancelled RDOs, and each
  // input one for stale results, so events of one cycle never displace each
  // other.
  for (genvar c = 0; c < NumChannels; c++) begin : g_channel_lane
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        err[c].valid  <= 1'b0;
        err[c].code   <= ERR_NONE;
        err[c].detail <= '0;
      end else begin
        err[c].valid  <= event_valid[c];
        err[c].code   <= event_code[c];
        err[c].detail <= ErrDetailWidth'(event_bit[c]);
      end
    end
  end

  for (genvar i = 0; i < NumInputs; i++) begin : g_stale_lane
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        err[StaleLane+i].valid  <= 1'b0;
        err[StaleLane+i].detail <= '0;
      end else begin
        err[StaleLane+i].valid  <= stale[i];
        err[StaleLane+i].detail <= ErrDetailWidth'(result_bit[i]);
      end
    end

    assign err[StaleLane+i].code = ERR_STALE_RESULT;
  end

endmodule
