// =============================================================================
// kq_cap_admit_formal.sv : ring and FIFO room proof of the capture admission
// =============================================================================

module kq_cap_admit_formal
  import kq_pkg::*;
  import kq_capture_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic    [ NumSources-1:0] complete,
    input record_t                   records   [NumSources],
    input logic                      accepting,
    input logic                      draining,
    input logic    [  SizeWidth-1:0] size,
    input logic    [OffsetWidth-1:0] rptr_write,
    input logic    [            1:0] read_step,
    input logic                      flush,
    input logic                      ring_clear,
    input logic    [OffsetWidth-1:0] wptr_step
);

  localparam int RecordShift = $clog2(RecordBytes);

  typedef logic [OffsetWidth:0] span_t;

  logic [DropCountWidth-1:0] drop_count;
  logic                      queued;
  logic [   OffsetWidth-1:0] mask;
  logic [   OffsetWidth-1:0] mask_next;
  logic [   OffsetWidth-1:0] rptr;
  logic [  FifoPtrWidth-1:0] read_ptr;
  logic [   OffsetWidth-1:0] flush_offset;
  logic                      write_en;
  logic [ FifoAddrWidth-1:0] write_addr;
  logic [  CapDataWidth-1:0] write_data;
  logic [  FifoPtrWidth-1:0] commit_ptr;
  logic [  FifoPtrWidth-1:0] alloc_ptr;
  logic                      writing;

  kq_cap_admit u_admit (
      .clk         (clk),
      .rst_n       (rst_n),
      .complete    (complete),
      .records     (records),
      .drop_count  (drop_count),
      .queued      (queued),
      .accepting   (accepting),
      .draining    (draining),
      .mask        (mask),
      .mask_next   (mask_next),
      .rptr        (rptr),
      .read_ptr    (read_ptr),
      .flush       (flush),
      .flush_offset(flush_offset),
      .ring_clear  (ring_clear),
      .write_en    (write_en),
      .write_addr  (write_addr),
      .write_data  (write_data),
      .commit_ptr  (commit_ptr),
      .alloc_ptr   (alloc_ptr),
      .writing     (writing)
  );

  // ===========================================================================
  // Host and engine around the admission
  // ===========================================================================

  // Reference offsets: alloc advances by the admitted records and the
  // committed write pointer follows it. A drain flush returns the allocation
  // to the committed pointer, and the flush of a capture reset clears both.
  // The host writes RPTR with any value in any cycle, and the capture reset
  // clears it after its flush. SIZE takes any value from 4 KB to 64 KB in any
  // cycle, with the mask register one cycle behind it as in kq_cap_regs.
  logic  [OffsetWidth-1:0] alloc;
  logic  [OffsetWidth-1:0] alloc_next;
  logic  [OffsetWidth-1:0] wptr;
  logic  [OffsetWidth-1:0] held;
  logic  [OffsetWidth-1:0] uncommitted;
  logic  [OffsetWidth-1:0] rptr_q;
  logic  [OffsetWidth-1:0] rptr_2q;
  logic  [OffsetWidth-1:0] counted;
  span_t                   ring_limit;
  span_t                   rule_slots;
  logic  [            3:0] rule_room;

  assign mask_next = ring_mask(size);
  assign held = (alloc - rptr) & mask;
  assign uncommitted = (alloc - wptr) & mask;
  assign flush_offset = ring_clear ? '0 : wptr;
  assign alloc_next = ((flush ? flush_offset : alloc) +
                       (OffsetWidth'(u_admit.admitted) << RecordShift)) & mask;
  assign counted = (alloc - rptr_2q) & mask;
  assign ring_limit = span_t'(mask) + 1'b1 - span_t'(RecordBytes);

  // Room by the ring rule, capped at the width of the count
  assign rule_slots = (span_t'(mask) + 1'b1 - span_t'(counted)) >> RecordShift;
  always_comb begin
    if (rule_slots == '0) begin
      rule_room = '0;
    end else if (rule_slots > span_t'(16)) begin
      rule_room = 4'd15;
    end else begin
      rule_room = 4'(rule_slots - 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask     <= ring_mask(SizeWidth'(SizeMin));
      alloc    <= '0;
      wptr     <= '0;
      rptr     <= '0;
      read_ptr <= '0;
    end else begin
      mask     <= mask_next;
      alloc    <= alloc_next;
      wptr     <= flush ? flush_offset : (wptr + (wptr_step << RecordShift)) & mask;
      rptr     <= ring_clear ? '0 : rptr_write;
      read_ptr <= flush ? '0 : read_ptr + FifoPtrWidth'(read_step);
    end
  end

  // RPTR as the admission counts it
  always_ff @(posedge clk) begin
    if (!rst_n || ring_clear) begin
      rptr_q  <= '0;
      rptr_2q <= '0;
    end else begin
      rptr_q  <= rptr;
      rptr_2q <= rptr_q;
    end
  end

  // ===========================================================================
  // Assumptions
  // ===========================================================================

  logic past_valid = 1'b0;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  always_comb begin
    if (!past_valid) begin
      assume (!rst_n);
    end
  end

  always_ff @(posedge clk) begin
    if (past_valid) begin
      // ring sizes from 4 KB to 64 KB here
      assume (size >= SizeWidth'(SizeMin) && size <= SizeWidth'(16));

      // Records are committed behind the allocation, and the FIFO is read
      // only up to the written beats.
      assume (wptr_step <= (OffsetWidth'(1) << (OffsetWidth - RecordShift - 1)));
      assume ((wptr_step << RecordShift) <= uncommitted);
      assume (FifoPtrWidth'(read_step) <= FifoPtrWidth'(commit_ptr - read_ptr));

      // the flush ends a drain, in its first cycle too, while the payload of
      // the last header still goes into the FIFO
      assume (!flush || draining);
      assume (!ring_clear || flush);

      // records are refused in the drain and in the cycle after its flush
      assume (!accepting || (!flush && !$past(flush)));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (past_valid && rst_n && $past(rst_n)) begin
      // the mask is that of a ring from 4 KB to 64 KB
      assert (mask[SizeMin-1:0] == '1 && mask[OffsetWidth-1:16] == '0 &&
              ((mask + 1'b1) & mask) == '0);

      // the engine's allocation is the reference offset
      assert (u_admit.alloc_q == alloc);

      // A free slot stays after every record admitted, with RPTR as the
      // admission counts it, and the room never claims more. Records admitted
      // against an older RPTR can stand closer than a slot to a new one, so
      // only a room above zero is judged.
      assert (u_admit.admitted == '0 ||
              span_t'(counted) + (span_t'(u_admit.admitted) << RecordShift) <= ring_limit);
      assert (!accepting || u_admit.ring_room == '0 ||
              span_t'(counted) + (span_t'(u_admit.ring_room) << RecordShift) <= ring_limit);

      // nor less, so no record is dropped that the rule admits
      assert (!accepting || u_admit.ring_room == rule_room);

      // the FIFO and the staging queue never overflow
      assert (FifoPtrWidth'(alloc_ptr - read_ptr) <= FifoPtrWidth'(FifoDepth));
      assert (u_admit.stage_used <= 4'(8));

      // pointer bookkeeping behind the room counts
      assert (FifoPtrWidth'(alloc_ptr - u_admit.write_ptr) ==
              FifoPtrWidth'(2 * u_admit.stage_used));
      assert (u_admit.write_ptr - commit_ptr == (u_admit.second_q ? FifoPtrWidth'(2) : '0));
      assert (FifoPtrWidth'(commit_ptr - read_ptr) <= FifoPtrWidth'(FifoDepth));
      assert (u_admit.rptr_q == rptr_q);

      // every completed record is admitted or counted as dropped
      assert (int'(drop_count) + int'(u_admit.admitted_q) == $countones($past(complete)));

      // reachable: records held in the ring while others drop
      cover (held >= OffsetWidth'(8 * RecordBytes) && drop_count != '0);
      cover (drop_count != '0 && accepting);
      cover (mask != $past(mask) && held >= OffsetWidth'(8 * RecordBytes) &&
             u_admit.admitted != '0);
    end
  end

endmodule
