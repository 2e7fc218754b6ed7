// =============================================================================
// kq_link_events_chk.sv : bound assertions for kq_link_events
// =============================================================================

module kq_link_events_chk
  import kq_pkg::*;
#(
    parameter int TimeBits,
    parameter int Depth,

    localparam int CountWidth = $clog2(Depth + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [   TimeBits-1:0] now,
    input logic                   insert,
    input logic [   TimeBits-1:0] insert_target,
    input logic [NumTriggers-1:0] insert_lines,
    input logic                   full,
    input logic                   empty,
    input logic [ CountWidth-1:0] count,
    input logic [NumTriggers-1:0] fire
);

  typedef logic [TimeBits-1:0] stamp_t;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Inserts
  // ===========================================================================

  stamp_t lead;

  assign lead = insert_target - now;

  a_insert_when_full :
  assert property (insert |-> !full)
  else $error("kq_link_events_chk: insert while full");

  a_insert_lead :
  assert property (insert |-> lead >= stamp_t'(2) && !lead[TimeBits-1])
  else $error("kq_link_events_chk: target %0d too near time %0d", insert_target, now);

  a_insert_lines :
  assert property (insert |-> insert_lines != '0)
  else $error("kq_link_events_chk: insert without lines");

  // ===========================================================================
  // Flags and count
  // ===========================================================================

  a_reset_state :
  assert property (disable iff (1'b0) !rst_n |=> empty && count == '0 && fire == '0)
  else $error("kq_link_events_chk: not empty after reset");

  a_count_range :
  assert property (int'(count) <= Depth)
  else $error("kq_link_events_chk: count %0d above depth", count);

  a_full_flag :
  assert property (full == (int'(count) == Depth))
  else $error("kq_link_events_chk: full flag disagrees with count");

  a_empty_flag :
  assert property (empty == (count == '0))
  else $error("kq_link_events_chk: empty flag disagrees with count");

  // ===========================================================================
  // Firing
  // ===========================================================================

  // A reference of the accepted entries, each dropped in the cycle the time
  // base equals its target, so an entry fired early, late, twice or never
  // shows as a difference of the fire lines.
  logic                     shadow_valid  [Depth];
  stamp_t                   shadow_target [Depth];
  logic   [NumTriggers-1:0] shadow_lines  [Depth];
  logic   [NumTriggers-1:0] expected_fire;
  int                       shadow_count;

  always_comb begin
    expected_fire = '0;
    shadow_count  = 0;
    for (int k = 0; k < Depth; k++) begin
      if (shadow_valid[k] && shadow_target[k] == now) begin
        expected_fire = expected_fire | shadow_lines[k];
      end
      if (shadow_valid[k] && shadow_target[k] != now) begin
        shadow_count++;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < Depth; k++) begin
        shadow_valid[k] <= 1'b0;
      end
    end else begin
      logic taken;
      taken = 1'b0;
      for (int k = 0; k < Depth; k++) begin
        if (shadow_valid[k] && shadow_target[k] == now) begin
          shadow_valid[k] <= 1'b0;
        end
        if (insert && !full && !taken && (!shadow_valid[k] || shadow_target[k] == now)) begin
          shadow_valid[k]  <= 1'b1;
          shadow_target[k] <= insert_target;
          shadow_lines[k]  <= insert_lines;
          taken = 1'b1;
        end
      end
    end
  end

  a_fire :
  assert property (fire == expected_fire)
  else $error("kq_link_events_chk: fire %b at time %0d, expected %b", fire, now, expected_fire);

  a_shadow_count :
  assert property (int'(count) == shadow_count)
  else $error("kq_link_events_chk: count %0d, %0d entries accepted", count, shadow_count);

endmodule

bind kq_link_events kq_link_events_chk #(
    .TimeBits(TimeBits),
    .Depth   (Depth)
) u_kq_link_events_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .now          (now),
    .insert       (insert),
    .insert_target(insert_target),
    .insert_lines (insert_lines),
    .full         (full),
    .empty        (empty),
    .count        (count),
    .fire         (fire)
);
