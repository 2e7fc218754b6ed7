// =============================================================================
// kq_fifo_chk.sv : bound assertions for kq_fifo
// =============================================================================

module kq_fifo_chk #(
    parameter int Width,
    parameter int Depth,

    localparam int CountWidth = $clog2(Depth + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push,
    input logic [     Width-1:0] push_data,
    input logic                  full,
    input logic                  pop,
    input logic [     Width-1:0] pop_data,
    input logic                  empty,
    input logic [CountWidth-1:0] count
);

  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  logic push_accept;
  logic pop_accept;

  assign pop_accept  = pop && !empty;
  assign push_accept = push && (!full || pop_accept);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Protocol
  // ===========================================================================

  a_push_when_full :
  assert property (push && full |-> pop)
  else $error("kq_fifo_chk: push while full without a pop");

  a_pop_when_empty :
  assert property (pop |-> !empty)
  else $error("kq_fifo_chk: pop while empty");

  // ===========================================================================
  // Flags and count
  // ===========================================================================

  a_reset_state :
  assert property (disable iff (1'b0) !rst_n |=> empty && !full && count == '0)
  else $error("kq_fifo_chk: not empty after reset");

  a_flags_known :
  assert property (!$isunknown({full, empty, count}))
  else $error("kq_fifo_chk: unknown flag or count");

  a_count_range :
  assert property (int'(count) <= Depth)
  else $error("kq_fifo_chk: count %0d above depth", count);

  a_full_flag :
  assert property (full == (count == FullCount))
  else $error("kq_fifo_chk: full flag disagrees with count");

  a_empty_flag :
  assert property (empty == (count == '0))
  else $error("kq_fifo_chk: empty flag disagrees with count");

  a_count_up :
  assert property (push_accept && !pop_accept |=> count == $past(count) + 1'b1)
  else $error("kq_fifo_chk: count did not follow a push");

  a_count_down :
  assert property (pop_accept && !push_accept |=> count == $past(count) - 1'b1)
  else $error("kq_fifo_chk: count did not follow a pop");

  a_count_hold :
  assert property (push_accept == pop_accept |=> $stable(count))
  else $error("kq_fifo_chk: count moved without a net operation");

  // ===========================================================================
  // Head of queue
  // ===========================================================================

  a_head_stable :
  assert property (!empty && !pop |=> pop_data == $past(pop_data))
  else $error("kq_fifo_chk: head changed without a pop");

  a_fall_through :
  assert property (empty && push |=> !empty && pop_data == $past(push_data))
  else $error("kq_fifo_chk: pushed word did not fall through");

  // ===========================================================================
  // Order of words
  // ===========================================================================

  // A shadow queue of the accepted words, so a word lost, duplicated or
  // overtaken shows at the pop that should have returned it.
  logic [Width-1:0] shadow[Depth];
  int unsigned shadow_head;
  int unsigned shadow_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_head  <= 0;
      shadow_count <= 0;
    end else begin
      if (push_accept) begin
        shadow[(shadow_head + shadow_count) % Depth] <= push_data;
      end
      if (pop_accept) begin
        shadow_head <= (shadow_head + 1) % Depth;
      end
      shadow_count <= shadow_count + 32'(push_accept) - 32'(pop_accept);
    end
  end

  a_order :
  assert property (pop_accept |-> pop_data == shadow[shadow_head])
  else $error("kq_fifo_chk: word popped out of order");

  a_shadow_count :
  assert property (int'(count) == int'(shadow_count))
  else $error("kq_fifo_chk: count differs from the accepted words");

endmodule

bind kq_fifo kq_fifo_chk #(
    .Width(Width),
    .Depth(Depth)
) u_kq_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .full     (full),
    .pop      (pop),
    .pop_data (pop_data),
    .empty    (empty),
    .count    (count)
);
