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
    input logic                         clk,
    input logic                         rst_n,
    input logic [       NumSources-1:0] complete,
    input logic                         accepting,
    input logic [   DropCountWidth-1:0] drop_count,
    input logic [      OffsetWidth-1:0] mask,
    input logic [      OffsetWidth-1:0] rptr,
    input logic [      OffsetWidth-1:0] alloc_q,
    input logic [        RoomWidth-1:0] ring_room,
    input logic [       CountWidth-1:0] admitted_q,
    input logic [     FifoPtrWidth-1:0] alloc_ptr,
    input logic [     FifoPtrWidth-1:0] read_ptr,
    input logic [    StagePtrWidth-1:0] stage_used
);

  localparam int RecordShift = $clog2(RecordBytes);
  localparam int StageDepth = 1 << (StagePtrWidth - 1);

  logic [OffsetWidth-1:0] held;

  assign held = (alloc_q - rptr) & mask;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Ring, FIFO and staging room
  // ===========================================================================

  // These hold while the host reads whole committed records only, as the
  // specification requires of the read pointer.
  a_ring_slot_free :
  assert property (held <= mask + 1 - OffsetWidth'(RecordBytes))
  else $error("kq_cap_admit_chk: ring allocation over unread data");

  // The room is stale in the cycle after a drain ends, because the flush
  // moved the allocation, and records are refused in that cycle, so it is
  // judged only while records are taken.
  a_ring_room_honest :
  assert property (accepting |-> held + (OffsetWidth'(ring_room) << RecordShift) <=
                   mask + 1 - OffsetWidth'(RecordBytes))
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
    .alloc_q   (alloc_q),
    .ring_room (ring_room),
    .admitted_q(admitted_q),
    .alloc_ptr (alloc_ptr),
    .read_ptr  (read_ptr),
    .stage_used(stage_used)
);
