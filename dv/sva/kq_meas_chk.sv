// =============================================================================
// kq_meas_chk.sv : bound assertions for kq_meas
// =============================================================================

module kq_meas_chk
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // announcements and arbitration
    input logic [   NumChannels-1:0] announce,
    input logic [   NumChannels-1:0] input_sel,
    input logic [ResultBitWidth-1:0] request_bit[NumChannels],
    input logic [   NumChannels-1:0] cut,
    input logic [   NumChannels-1:0] owner,
    input logic [   NumChannels-1:0] accept,
    input logic [     NumInputs-1:0] busy_ahead,
    input logic [     NumInputs-1:0] cut_window,
    input logic [     NumInputs-1:0] slot_live  [          3],
    input logic [ NumResultBits-1:0] own_ahead,
    input logic [ NumResultBits-1:0] own_soon,

    // windows and results
    input logic [     NumInputs-1:0] window_start,
    input logic [ResultBitWidth-1:0] window_bit  [    NumInputs],
    input logic [      TagWidth-1:0] window_tag  [    NumInputs],
    input logic [     NumInputs-1:0] result_valid,
    input logic [ResultBitWidth-1:0] result_bit  [    NumInputs],
    input logic [      TagWidth-1:0] result_tag  [    NumInputs],
    input logic [     NumInputs-1:0] take,
    input logic [      TagWidth-1:0] tag         [NumResultBits],

    // outcome register and view
    input logic [NumResultBits-1:0] deliver,
    input logic [NumResultBits-1:0] valid,
    input logic [NumResultBits-1:0] value,
    input logic [NumResultBits-1:0] invalid,
    input logic [NumResultBits-1:0] pending,
    input logic [NumResultBits-1:0] view_valid,
    input logic [NumResultBits-1:0] view_value,
    input logic [NumResultBits-1:0] view_invalid,
    input logic [NumResultBits-1:0] view_pending,
    input logic [NumResultBits-1:0] view_delivered,

    // events and lanes
    input logic [            NumChannels-1:0] rejected,
    input logic [            NumChannels-1:0] event_valid,
    input logic [              NumInputs-1:0] stale,
    input logic [NumChannels + NumInputs-1:0] lane_valid
);

  typedef logic [NumResultBits-1:0] bit_mask_t;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Arbitration
  // ===========================================================================

  logic [NumChannels-1:0] shared_owner;
  logic [NumChannels-1:0] lower_passed;
  logic [NumChannels-1:0] lowest_missed;
  logic [  NumInputs-1:0] input_accepts;

  // For every pair of channels on one bit or one input, only the lower one
  // may own or be accepted, and the lowest announcer of a bit always owns it.
  always_comb begin
    shared_owner  = '0;
    lower_passed  = '0;
    lowest_missed = '0;
    for (int c = 0; c < NumChannels; c++) begin
      logic lower_on_bit;
      lower_on_bit = 1'b0;
      for (int lower = 0; lower < c; lower++) begin
        if (announce[lower] && request_bit[lower] == request_bit[c]) begin
          lower_on_bit = 1'b1;
          shared_owner[c] |= owner[lower] && owner[c];
        end
        lower_passed[c] |= accept[c] && announce[lower] && input_sel[lower] == input_sel[c];
      end
      lowest_missed[c] = announce[c] && !lower_on_bit && !owner[c];
    end
    for (int i = 0; i < NumInputs; i++) begin
      input_accepts[i] = 1'b0;
      for (int c = 0; c < NumChannels; c++) begin
        if (accept[c] && int'(input_sel[c]) == i) begin
          input_accepts[i] = input_accepts[i] ^ 1'b1;
        end
      end
    end
  end

  a_one_owner :
  assert property (shared_owner == '0)
  else $error("kq_meas_chk: channels %b own a bit that a lower channel owns", shared_owner);

  a_lowest_owns :
  assert property (lowest_missed == '0)
  else $error("kq_meas_chk: lowest announcers %b do not own their bits", lowest_missed);

  a_lowest_wins_input :
  assert property (lower_passed == '0)
  else $error("kq_meas_chk: channels %b accepted over a lower channel on one input", lower_passed);

  a_no_announce_when_cut :
  assert property ((announce & cut) == '0)
  else $error("kq_meas_chk: channels %b announce in the cycle of their cut", announce & cut);

  a_accept_owner :
  assert property ((accept & ~owner) == '0)
  else $error("kq_meas_chk: accepted RDO does not own its bit");

  // ===========================================================================
  // One window per input
  // ===========================================================================

  // The windows in the three stages and the one held by the demodulator past
  // three cycles never overlap.
  for (genvar i = 0; i < NumInputs; i++) begin : g_input
    logic [3:0] live;
    assign live = {
      slot_live[0][i], slot_live[1][i], slot_live[2][i], busy_ahead[i] && !cut_window[i]
    };

    a_one_window :
    assert property ($onehot0(live))
    else $error("kq_meas_chk: input %0d has overlapping windows (%b)", i, live);
  end

  // ===========================================================================
  // Outcome register
  // ===========================================================================

  bit_mask_t view_pending_last;
  bit_mask_t deliver_last;
  bit_mask_t later_owner;
  bit_mask_t usable;
  bit_mask_t watched;
  logic [NumInputs-1:0] watch_valid;
  logic [ResultBitWidth-1:0] watch_bit[NumInputs];
  logic [TagWidth-1:0] watch_tag[NumInputs];
  logic [NumInputs-1:0] old_tag_taken;

  assign later_owner = own_soon | own_ahead;
  assign usable      = valid & ~pending & ~invalid;

  logic was_running;

  always_ff @(posedge clk) begin
    view_pending_last <= view_pending;
    deliver_last      <= deliver;
    was_running       <= rst_n;
  end

  // A window is watched from its start until its result is presented, while
  // its RDO is still the newest owner of the bit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_valid <= '0;
    end else begin
      for (int i = 0; i < NumInputs; i++) begin
        if (window_start[i]) begin
          watch_valid[i] <= 1'b1;
          watch_bit[i]   <= window_bit[i];
          watch_tag[i]   <= window_tag[i];
        end else if (result_valid[i] && result_tag[i] == watch_tag[i]) begin
          watch_valid[i] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    watched = '0;
    for (int i = 0; i < NumInputs; i++) begin
      watched[watch_bit[i]] |= watch_valid[i] && watch_tag[i] == tag[watch_bit[i]];
      old_tag_taken[i] = take[i] &&
          (result_tag[i] != tag[result_bit[i]] || later_owner[result_bit[i]]);
    end
  end

  a_open_not_usable :
  assert property ((watched & usable) == '0)
  else
    $error(
        "kq_meas_chk: bits %h usable while their window is open (tags %0d %0d, bits %0d %0d)",
        watched & usable,
        watch_tag[0],
        watch_tag[1],
        watch_bit[0],
        watch_bit[1]
    );

  a_old_tag_dropped :
  assert property (old_tag_taken == '0)
  else $error("kq_meas_chk: results with an old tag written on inputs %b", old_tag_taken);

  a_stale_or_taken :
  assert property ((result_valid & ~(take ^ stale)) == '0)
  else $error("kq_meas_chk: result neither taken nor stale");

  a_pending_by_delivery :
  assert property (was_running |-> (view_pending_last & ~view_pending & ~deliver_last) == '0)
  else $error("kq_meas_chk: pending cleared without a delivery");

  a_delivery_newest :
  assert property ((deliver & later_owner) == '0)
  else $error("kq_meas_chk: delivery to a bit that a later RDO owns");

  a_owner_pending :
  assert property ((own_soon & ~view_pending) == '0)
  else $error("kq_meas_chk: owned bits not pending in the view of their start cycle");

  a_view_ahead :
  assert property (1'b1 |=> {valid, value, invalid, pending} == $past(
      {view_valid, view_value, view_invalid, view_pending}
  ))
  else $error("kq_meas_chk: outcome register does not follow the view");

  a_delivered_strobe :
  assert property (1'b1 |=> view_delivered == $past(deliver))
  else $error("kq_meas_chk: delivery strobes do not follow the writes");

  a_view_known :
  assert property (!$isunknown(
      {view_valid, view_value, view_invalid, view_pending, view_delivered, window_start}
  ))
  else $error("kq_meas_chk: unknown outcome view or window start");

  // ===========================================================================
  // Events
  // ===========================================================================

  a_rejection_event :
  assert property ((rejected & ~event_valid) == '0)
  else $error("kq_meas_chk: rejections %b without an event", rejected);

  a_lanes_follow :
  assert property (1'b1 |=> lane_valid == $past({stale, event_valid}))
  else $error("kq_meas_chk: lane events %b do not follow the events", lane_valid);

  // ===========================================================================
  // One accept per input
  // ===========================================================================

  for (genvar i = 0; i < NumInputs; i++) begin : g_accept
    logic [NumChannels-1:0] accepted_here;

    always_comb begin
      for (int c = 0; c < NumChannels; c++) begin
        accepted_here[c] = accept[c] && int'(input_sel[c]) == i;
      end
    end

    a_one_accept :
    assert property ($onehot0(accepted_here))
    else $error("kq_meas_chk: channels %b accepted on input %0d in one cycle", accepted_here, i);
  end

endmodule

bind kq_meas kq_meas_chk u_kq_meas_chk (
    .clk(clk),
    .rst_n(rst_n),
    .announce(announce),
    .input_sel(input_sel),
    .request_bit(request_bit),
    .cut(cut),
    .owner(u_rdo_arb.owner),
    .accept(u_rdo_arb.accept),
    .busy_ahead(busy_ahead),
    .cut_window(window_cut),
    .slot_live(u_rdo_arb.slot_live),
    .own_ahead(own_ahead),
    .own_soon(own_soon),
    .window_start(window_start),
    .window_bit(window_bit),
    .window_tag(window_tag),
    .result_valid(result_valid),
    .result_bit(result_bit),
    .result_tag(result_tag),
    .take(u_outcome.take),
    .tag(tag),
    .deliver(u_outcome.deliver),
    .valid(valid),
    .value(value),
    .invalid(invalid),
    .pending(pending),
    .view_valid(outcome.valid),
    .view_value(outcome.value),
    .view_invalid(outcome.invalid),
    .view_pending(outcome.pending),
    .view_delivered(outcome.delivered),
    .rejected(rejected),
    .event_valid(event_valid),
    .stale(stale),
    .lane_valid({
      err[9].valid,
      err[8].valid,
      err[7].valid,
      err[6].valid,
      err[5].valid,
      err[4].valid,
      err[3].valid,
      err[2].valid,
      err[1].valid,
      err[0].valid
    })
);
