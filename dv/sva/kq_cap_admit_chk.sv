// =============================================================================
// kq_cap_admit_chk.sv : bound assertions for the capture admission
// =============================================================================

module kq_cap_admit_chk
  import kq_pkg::*;
  import kq_capture_pkg::*;
#(
    localparam int CountWidth    = $clog2(NumSources + 1),
    localparam int StagePtrWidth = 4,
    localparam int RoomWidth     = 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [    NumSources-1:0] complete,
    input logic                      accepting,
    input logic [DropCountWidth-1:0] drop_count,
    input logic [   OffsetWidth-1:0] mask,
    input logic [   OffsetWidth-1:0] rptr,
    input logic                      ring_clear,
    input logic [   OffsetWidth-1:0] alloc_q,
    input logic [     RoomWidth-1:0] ring_room,
    input logic [    CountWidth-1:0] admitted,
    input logic [    CountWidth-1:0] admitted_q,
    input logic [  FifoPtrWidth-1:0] alloc_ptr,
    input logic [  FifoPtrWidth-1:0] read_ptr,
    input logic [ StagePtrWidth-1:0] stage_used
);

  localparam int RecordShift = $clog2(RecordBytes);
  localparam int StageDepth = 1 << (StagePtrWidth - 1);

  typedef logic [OffsetWidth:0] span_t;

  logic  [OffsetWidth-1:0] rptr_q;
  logic  [OffsetWidth-1:0] rptr_2q;
  logic  [OffsetWidth-1:0] held;
  span_t                   ring_limit;

  // RPTR as the admission counts it, two cycles old and cleared at the drain
  // end of a capture reset. The ring size is that of the cycle judged, so a
  // SIZE write counts from the cycle the mask takes it.
  always_ff @(posedge clk) begin
    if (!rst_n || ring_clear) begin
      rptr_q  <= '0;
      rptr_2q <= '0;
    end else begin
      rptr_q  <= rptr;
      rptr_2q <= rptr_q;
    end
  end

  assign held       = (alloc_q - rptr_2q) & mask;
  assign ring_limit = span_t'(mask) + 1'b1 - span_t'(RecordBytes);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Ring, FIFO and staging room
  // ===========================================================================

  a_ring_slot_free :
  assert property (admitted != '0 |->
                   span_t'(held) + (span_t'(admitted) << RecordShift) <= ring_limit)
  else $error("kq_cap_admit_chk: record admitted over unread ring data");

  // The room is stale in the cycle after a drain ends, because the flush
  // moved the allocation, and records are refused in that cycle, so it is
  // judged only while records are taken. Records admitted against an older
  // RPTR can stand closer than a slot to a new one, so an empty room is never
  // judged.
  a_ring_room_honest :
  assert property (accepting && ring_room != '0 |->
                   span_t'(held) + (span_t'(ring_room) << RecordShift) <= ring_limit)
  else $error("kq_cap_admit_chk: ring room overstated");

  a_fifo_room :
  assert property (alloc_ptr - read_ptr <= FifoPtrWidth'(FifoDepth))
  else $error("kq_cap_admit_chk: FIFO allocated past its depth");

  a_stage_room :
  assert property (int'(stage_used) <= StageDepth)
  else $error("kq_cap_admit_chk: staging queue overflow");

  // ===========================================================================
  // Records admitted or counted
  // ===========================================================================

  a_record_counted :
  assert property (rst_n |=> int'(drop_count) + int'(admitted_q) == $countones($past(complete)))
  else $error("kq_cap_admit_chk: a completed record was neither admitted nor dropped");

endmodule

bind kq_cap_admit kq_cap_admit_chk u_kq_cap_admit_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .complete  (complete),
    .accepting (accepting),
    .drop_count(drop_count),
    .mask      (mask),
    .rptr      (rptr),
    .ring_clear(ring_clear),
    .alloc_q   (alloc_q),
    .ring_room (ring_room),
    .admitted  (admitted),
    .admitted_q(admitted_q),
    .alloc_ptr (alloc_ptr),
    .read_ptr  (read_ptr),
    .stage_used(stage_used)
);
