// =============================================================================
// kq_meas_chk.sv : bound assertions for kq_meas
// =============================================================================

module kq_meas_chk
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // requests and input state
    input logic [   NumChannels-1:0] announce,
    input logic [   NumChannels-1:0] input_sel,
    input logic [ResultBitWidth-1:0] request_bit   [NumChannels],
    input logic [  DiscSetWidth-1:0] request_disc  [NumChannels],
    input logic [   WindowWidth-1:0] request_window[NumChannels],
    input logic [   NumChannels-1:0] start_marker,
    input logic [     NumInputs-1:0] busy_next,
    input logic [     NumInputs-1:0] update_mode,
    input logic [     NumInputs-1:0] in_reset,

    // windows and results
    input logic [     NumInputs-1:0] window_start,
    input logic [ResultBitWidth-1:0] window_bit    [NumInputs],
    input logic [  DiscSetWidth-1:0] window_disc   [NumInputs],
    input logic [   WindowWidth-1:0] window_length [NumInputs],
    input logic [      TagWidth-1:0] window_tag    [NumInputs],
    input logic [     NumInputs-1:0] result_valid,
    input logic [ResultBitWidth-1:0] result_bit    [NumInputs],
    input logic [     NumInputs-1:0] result_value,
    input logic [     NumInputs-1:0] result_invalid,
    input logic [      TagWidth-1:0] result_tag    [NumInputs],

    // decisions and register writes
    input logic      [   NumChannels-1:0] rejected,
    input err_code_e                      reject_code[NumChannels],
    input logic      [ResultBitWidth-1:0] reject_bit [NumChannels],
    input logic      [     NumInputs-1:0] stale,
    input logic      [ NumResultBits-1:0] write,

    // register state and the channel view of the next cycle
    input logic [NumResultBits-1:0] valid,
    input logic [NumResultBits-1:0] value,
    input logic [NumResultBits-1:0] invalid,
    input logic [NumResultBits-1:0] pending,
    input logic [NumResultBits-1:0] default_value,
    input logic [NumResultBits-1:0] view_valid,
    input logic [NumResultBits-1:0] view_value,
    input logic [NumResultBits-1:0] view_invalid,
    input logic [NumResultBits-1:0] view_pending,
    input logic [NumResultBits-1:0] view_delivered,
    input logic [NumResultBits-1:0] view_default,

    // log and counters
    input logic                           err_valid,
    input err_code_e                      err_code,
    input logic      [ErrDetailWidth-1:0] err_detail,
    input logic                           stale_clear,
    input logic                           rejected_clear,
    input logic      [  RegDataWidth-1:0] stale_count,
    input logic      [  RegDataWidth-1:0] rejected_count
);

  localparam int QueueDepth = 4;
  localparam int QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int SlotWidth = $clog2(QueueDepth);

  typedef logic [NumResultBits-1:0] bit_mask_t;
  typedef logic [NumChannels-1:0] channel_mask_t;
  typedef logic [ResultBitWidth+TagWidth-1:0] ticket_t;

  logic model_valid;
  logic [5*NumResultBits-1:0] view_last;

  always_ff @(posedge clk) begin
    model_valid <= rst_n;
  end

  // ===========================================================================
  // Arbitration model
  // ===========================================================================

  // Winners are found as the lowest set bit of each request mask.
  channel_mask_t winner;
  channel_mask_t owner;
  channel_mask_t blocked;
  channel_mask_t accept;
  err_code_e     code    [NumChannels];
  bit_mask_t     owned;
  bit_mask_t     refused;

  always_comb begin
    winner = '0;
    owner  = '0;
    owned  = '0;
    for (int i = 0; i < NumInputs; i++) begin
      channel_mask_t on_input;
      for (int c = 0; c < NumChannels; c++) begin
        on_input[c] = announce[c] && (int'(input_sel[c]) == i);
      end
      winner |= on_input & (~on_input + 1'b1);
    end
    for (int b = 0; b < NumResultBits; b++) begin
      channel_mask_t on_bit;
      for (int c = 0; c < NumChannels; c++) begin
        on_bit[c] = announce[c] && (int'(request_bit[c]) == b);
      end
      owner |= on_bit & (~on_bit + 1'b1);
      owned[b] = |on_bit;
    end
    refused = '0;
    for (int c = 0; c < NumChannels; c++) begin
      blocked[c] = busy_next[input_sel[c]] || in_reset[input_sel[c]] || update_mode[input_sel[c]];
      code[c] = !(winner[c] && owner[c]) ? ERR_RDO_COLLISION :
          (busy_next[input_sel[c]] || in_reset[input_sel[c]]) ? ERR_RDO_BUSY : ERR_RDO_UPDATE_MODE;
    end
    accept = winner & owner & ~blocked;
    for (int c = 0; c < NumChannels; c++) begin
      if (owner[c] && !accept[c]) begin
        refused[request_bit[c]] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Outcome model
  // ===========================================================================

  // The model keeps the tag of the latest owning RDO of each bit and whether
  // its result has been delivered. A bit is pending while that result is
  // outstanding.
  logic          [      TagWidth-1:0] tag_now         [NumResultBits];
  logic          [      TagWidth-1:0] tag_next        [NumResultBits];
  bit_mask_t                          done;
  bit_mask_t                          done_next;
  bit_mask_t                          owned_start;
  bit_mask_t                          refused_start;
  channel_mask_t                      announce_last;
  channel_mask_t                      accept_last;
  err_code_e                          code_last       [  NumChannels];

  bit_mask_t                          model_write;
  bit_mask_t                          model_value;
  bit_mask_t                          model_invalid;
  logic          [     NumInputs-1:0] model_stale;
  bit_mask_t                          flight_valid;
  bit_mask_t                          flight_value;
  bit_mask_t                          flight_invalid;
  logic          [      TagWidth-1:0] flight_tag      [NumResultBits];

  // A result is stale as well when an RDO takes its bit before the delivery,
  // in the write cycle or in the cycle after it.
  logic          [     NumInputs-1:0] model_take;
  logic          [     NumInputs-1:0] model_take_q;
  logic          [ResultBitWidth-1:0] model_take_bit_q[    NumInputs];

  always_comb begin
    model_write   = refused_start;
    model_value   = '0;
    model_invalid = refused_start;
    for (int i = 0; i < NumInputs; i++) begin
      model_stale[i] = result_valid[i] || (model_take_q[i] && owned[model_take_bit_q[i]]);
      model_take[i]  = 1'b0;
      if (result_valid[i] && !done[result_bit[i]] && (result_tag[i] == tag_now[result_bit[i]])
          && !owned[result_bit[i]] && !model_write[result_bit[i]]) begin
        model_take[i]                = 1'b1;
        model_stale[i]               = model_take_q[i] && owned[model_take_bit_q[i]];
        model_write[result_bit[i]]   = 1'b1;
        model_value[result_bit[i]]   = result_value[i];
        model_invalid[result_bit[i]] = result_invalid[i];
      end
    end
    for (int b = 0; b < NumResultBits; b++) begin
      tag_next[b] = tag_now[b] + TagWidth'(owned[b]);
      if (owned[b]) begin
        done_next[b] = 1'b0;
      end else if (flight_valid[b] && (flight_tag[b] == tag_next[b])) begin
        done_next[b] = 1'b1;
      end else begin
        done_next[b] = done[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done           <= '1;
      owned_start    <= '0;
      refused_start  <= '0;
      announce_last  <= '0;
      accept_last    <= '0;
      flight_valid   <= '0;
      model_take_q   <= '0;
      flight_value   <= '0;
      flight_invalid <= '0;
      for (int b = 0; b < NumResultBits; b++) begin
        tag_now[b]    <= '0;
        flight_tag[b] <= '0;
      end
    end else begin
      done          <= done_next;
      owned_start   <= owned;
      refused_start <= refused;
      announce_last <= announce;
      accept_last   <= accept;
      for (int b = 0; b < NumResultBits; b++) begin
        tag_now[b] <= tag_next[b];
        if (model_write[b]) begin
          flight_tag[b] <= tag_now[b];
        end
      end
      flight_valid <= model_write;
      model_take_q <= model_take;
      for (int i = 0; i < NumInputs; i++) begin
        model_take_bit_q[i] <= result_bit[i];
      end
      flight_value   <= model_value;
      flight_invalid <= model_invalid;
    end
    for (int c = 0; c < NumChannels; c++) begin
      code_last[c] <= code[c];
    end
    view_last <= {view_valid, view_value, view_invalid, view_pending, view_default};
  end

  // ===========================================================================
  // Windows and results per input
  // ===========================================================================

  // Results of one input return in window order, one per accepted window.
  ticket_t                       queue          [NumInputs] [QueueDepth];
  logic    [QueueCountWidth-1:0] queue_count    [NumInputs];
  logic    [      NumInputs-1:0] result_orphan;
  logic    [      NumInputs-1:0] result_wrong;
  logic    [      NumInputs-1:0] queue_over;
  logic    [      NumInputs-1:0] queue_pop;
  logic    [      NumInputs-1:0] queue_push;
  logic    [QueueCountWidth-1:0] queue_kept     [NumInputs];
  logic    [      NumInputs-1:0] window_wrong;
  logic    [      NumInputs-1:0] start_expected;
  logic    [ ResultBitWidth-1:0] start_bit      [NumInputs];
  logic    [   DiscSetWidth-1:0] start_disc     [NumInputs];
  logic    [    WindowWidth-1:0] start_window   [NumInputs];

  always_comb begin
    for (int i = 0; i < NumInputs; i++) begin
      result_orphan[i] = result_valid[i] && (queue_count[i] == '0);
      result_wrong[i]  = result_valid[i] && (queue_count[i] != '0) &&
          (queue[i][0] != {result_bit[i], result_tag[i]});
      window_wrong[i]  = window_start[i] && ((window_bit[i] != start_bit[i]) ||
          (window_disc[i] != start_disc[i]) || (window_length[i] != start_window[i]) ||
          (window_tag[i] != tag_now[window_bit[i]]));
      queue_pop[i] = result_valid[i] && (queue_count[i] != '0);
      queue_kept[i] = queue_count[i] - QueueCountWidth'(queue_pop[i]);
      queue_push[i] = window_start[i] && (queue_kept[i] != QueueCountWidth'(QueueDepth));
      queue_over[i] = window_start[i] && !queue_push[i];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < NumInputs; i++) begin
        queue_count[i] <= '0;
        for (int slot = 0; slot < QueueDepth; slot++) begin
          queue[i][slot] <= '0;
        end
      end
    end else begin
      for (int i = 0; i < NumInputs; i++) begin
        if (queue_pop[i]) begin
          for (int slot = 0; slot < QueueDepth - 1; slot++) begin
            queue[i][slot] <= queue[i][slot+1];
          end
        end
        if (queue_push[i]) begin
          queue[i][SlotWidth'(queue_kept[i])] <= {window_bit[i], window_tag[i]};
        end
        queue_count[i] <= queue_kept[i] + QueueCountWidth'(queue_push[i]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NumInputs; i++) begin
      start_expected[i] <= 1'b0;
      start_bit[i]      <= '0;
      start_disc[i]     <= '0;
      start_window[i]   <= '0;
      for (int c = 0; c < NumChannels; c++) begin
        if (accept[c] && (int'(input_sel[c]) == i)) begin
          start_expected[i] <= 1'b1;
          start_bit[i]      <= request_bit[c];
          start_disc[i]     <= request_disc[c];
          start_window[i]   <= request_window[c];
        end
      end
    end
  end

  // ===========================================================================
  // Error events and counters
  // ===========================================================================

  logic                           event_any;
  err_code_e                      event_code;
  logic      [ResultBitWidth-1:0] event_bit;
  logic                           event_last;
  err_code_e                      event_code_last;
  logic      [ResultBitWidth-1:0] event_bit_last;
  logic      [  RegDataWidth-1:0] stale_model;
  logic      [  RegDataWidth-1:0] rejected_model;
  logic      [   NumChannels-1:0] code_wrong;

  always_comb begin
    event_any  = 1'b0;
    event_code = ERR_NONE;
    event_bit  = '0;
    for (int i = NumInputs - 1; i >= 0; i--) begin
      if (stale[i]) begin
        event_any  = 1'b1;
        event_code = ERR_STALE_RESULT;
        event_bit  = (result_valid[i] && !model_take[i]) ? result_bit[i] : model_take_bit_q[i];
      end
    end
    for (int c = NumChannels - 1; c >= 0; c--) begin
      if (rejected[c]) begin
        event_any  = 1'b1;
        event_code = reject_code[c];
        event_bit  = reject_bit[c];
      end
    end
    for (int c = 0; c < NumChannels; c++) begin
      code_wrong[c] = rejected[c] && (reject_code[c] != code_last[c]);
    end
  end

  always_ff @(posedge clk) begin
    event_last      <= event_any;
    event_code_last <= event_code;
    event_bit_last  <= event_bit;
    stale_model     <= count_events(stale_count, stale_clear, $countones(stale));
    rejected_model  <= count_events(rejected_count, rejected_clear, $countones(rejected));
  end

  function automatic logic [RegDataWidth-1:0] count_events(logic [RegDataWidth-1:0] count,
                                                           logic clear, int increment);
    longint sum;
    sum = clear ? longint'(increment) : longint'(count) + longint'(increment);
    return (sum > longint'({RegDataWidth{1'b1}})) ? '1 : RegDataWidth'(sum);
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Requests and decisions
  // ===========================================================================

  a_start_marker :
  assert property (model_valid |-> start_marker == announce_last)
  else $error("kq_meas_chk: RDO start markers %b after announces %b", start_marker, announce_last);

  a_one_decision :
  assert property (model_valid |-> rejected == (announce_last & ~accept_last))
  else $error("kq_meas_chk: rejected %b, expected %b", rejected, announce_last & ~accept_last);

  a_reject_code :
  assert property (code_wrong == '0)
  else $error("kq_meas_chk: wrong rejection code on channels %b", code_wrong);

  a_window_start :
  assert property (model_valid |-> window_start == start_expected)
  else $error("kq_meas_chk: window starts %b, expected %b", window_start, start_expected);

  a_window_fields :
  assert property (window_wrong == '0)
  else $error("kq_meas_chk: window fields or tag wrong on inputs %b", window_wrong);

  a_input_busy :
  assert property ((window_start & ~busy_next) == '0)
  else $error("kq_meas_chk: input not busy after its window start");

  // ===========================================================================
  // Results
  // ===========================================================================

  a_result_expected :
  assert property (result_orphan == '0)
  else $error("kq_meas_chk: result without an accepted window on inputs %b", result_orphan);

  a_result_order :
  assert property (result_wrong == '0)
  else $error("kq_meas_chk: result bit or tag out of window order on inputs %b", result_wrong);

  a_queue_room :
  assert property (queue_over == '0)
  else $error("kq_meas_chk: more than %0d windows outstanding", QueueDepth);

  a_stale :
  assert property (stale == model_stale)
  else $error("kq_meas_chk: stale %b, expected %b", stale, model_stale);

  a_write :
  assert property (write == model_write)
  else $error("kq_meas_chk: write %h, expected %h", write, model_write);

  // ===========================================================================
  // Outcome register
  // ===========================================================================

  a_pending_covers :
  assert property (pending == ~done)
  else $error("kq_meas_chk: pending %h, outstanding %h", pending, ~done);

  a_owner_pending :
  assert property ((owned_start & ~pending) == '0)
  else $error("kq_meas_chk: owned bits %h not pending in the start cycle", owned_start);

  a_used_only_closed :
  assert property ((valid & ~pending & ~invalid & ~done) == '0)
  else $error("kq_meas_chk: usable bits %h with a window outstanding", valid & ~pending & ~done);

  a_state_known :
  assert property (!$isunknown({valid, value, invalid, pending, default_value}))
  else $error("kq_meas_chk: unknown outcome register");

  // ===========================================================================
  // Channel view, one cycle ahead
  // ===========================================================================

  a_view_ahead :
  assert property (model_valid |-> view_last == {valid, value, invalid, pending, default_value})
  else $error("kq_meas_chk: channel view of the last cycle differs from the register state");

  a_deliver_delay :
  assert property (view_delivered == (flight_valid & ~owned))
  else
    $error(
        "kq_meas_chk: delivery strobes %h, expected %h (delivery %0d cycles after the write)",
        view_delivered,
        flight_valid & ~owned,
        LDeliver
    );

  a_delivered_pending :
  assert property ((view_delivered & ~pending) == '0)
  else $error("kq_meas_chk: delivered bits %h were not pending", view_delivered & ~pending);

  a_delivered_content :
  assert property ((view_delivered & ~view_valid) == '0
                   && (view_delivered & (view_value ^ flight_value)) == '0
                   && (view_delivered & (view_invalid ^ flight_invalid)) == '0)
  else $error("kq_meas_chk: delivered flags or values wrong in %h", view_delivered);

  a_view_known :
  assert property (!$isunknown(
      {view_valid, view_value, view_invalid, view_pending}
  ) && !$isunknown(
      {view_delivered, view_default, window_start}
  ))
  else $error("kq_meas_chk: unknown outcome view or window start");

  // ===========================================================================
  // Log and counters
  // ===========================================================================

  a_event_logged :
  assert property (model_valid |-> err_valid == event_last)
  else $error("kq_meas_chk: log valid %b one cycle after events %b", err_valid, event_last);

  a_event_first :
  assert property (err_valid |-> err_code == event_code_last
                   && err_detail == ErrDetailWidth'(event_bit_last))
  else
    $error(
        "kq_meas_chk: logged %s bit %0d, expected %s bit %0d",
        err_code.name(),
        err_detail,
        event_code_last.name(),
        event_bit_last
    );

  a_stale_count :
  assert property (model_valid |-> stale_count == stale_model)
  else $error("kq_meas_chk: STALE %0d, expected %0d", stale_count, stale_model);

  a_rejected_count :
  assert property (model_valid |-> rejected_count == rejected_model)
  else $error("kq_meas_chk: REJECTED %0d, expected %0d", rejected_count, rejected_model);

endmodule

bind kq_meas kq_meas_chk u_kq_meas_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .announce      (announce),
    .input_sel     (input_sel),
    .request_bit   (request_bit),
    .request_disc  (request_disc),
    .request_window(request_window),
    .start_marker  (start_marker),
    .busy_next     (busy_next),
    .update_mode   (update_mode),
    .in_reset      (in_reset),
    .window_start  (window_start),
    .window_bit    (window_bit),
    .window_disc   (window_disc),
    .window_length (window_length),
    .window_tag    (window_tag),
    .result_valid  (result_valid),
    .result_bit    (result_bit),
    .result_value  (result_value),
    .result_invalid(result_invalid),
    .result_tag    (result_tag),
    .rejected      (rejected),
    .reject_code   (reject_code),
    .reject_bit    (reject_bit),
    .stale         (stale),
    .write         (u_outcome.write),
    .valid         (valid),
    .value         (value),
    .invalid       (invalid),
    .pending       (pending),
    .default_value (default_value),
    .view_valid    (outcome.valid),
    .view_value    (outcome.value),
    .view_invalid  (outcome.invalid),
    .view_pending  (outcome.pending),
    .view_delivered(outcome.delivered),
    .view_default  (outcome.default_value),
    .err_valid     (err.valid),
    .err_code      (err.code),
    .err_detail    (err.detail),
    .stale_clear   (stale_clear),
    .rejected_clear(rejected_clear),
    .stale_count   (stale_count),
    .rejected_count(rejected_count)
);
