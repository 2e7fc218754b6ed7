// =============================================================================
// kq_cap_admit.sv : record admission, staging and FIFO write
// =============================================================================

module kq_cap_admit
  import kq_pkg::*;
  import kq_capture_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // completed records, in their completion cycle
    input  logic    [    NumSources-1:0] complete,
    input  record_t                      records   [NumSources],
    output logic    [DropCountWidth-1:0] drop_count,
    output logic                         queued,

    // ring and engine state
    input logic                    accepting,
    input logic                    draining,
    input logic [ OffsetWidth-1:0] mask,
    input logic [ OffsetWidth-1:0] mask_next,
    input logic [ OffsetWidth-1:0] rptr,
    input logic [FifoPtrWidth-1:0] read_ptr,
    input logic                    flush,
    input logic [ OffsetWidth-1:0] flush_offset,
    input logic                    ring_clear,

    // FIFO write port and committed records
    output logic                     write_en,
    output logic [FifoAddrWidth-1:0] write_addr,
    output logic [ CapDataWidth-1:0] write_data,
    output logic [ FifoPtrWidth-1:0] commit_ptr,
    output logic [ FifoPtrWidth-1:0] alloc_ptr,
    output logic                     writing
);

  localparam int CountWidth = $clog2(NumSources + 1);
  localparam int StageDepth = 8;
  localparam int StageAddrWidth = $clog2(StageDepth);
  localparam int StagePtrWidth = StageAddrWidth + 1;
  localparam int RoomWidth = 4;
  localparam int RecordShift = $clog2(RecordBytes);
  localparam int BeatShift = $clog2(BeatsPerRecord);

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [RoomWidth-1:0] room_t;

  localparam room_t RoomMax = '1;
  localparam count_t AllSources = count_t'(NumSources);

  if (int'(RoomMax) < NumSources) begin : g_room_check
    $error("kq_cap_admit: ring room count too narrow for one cycle of admissions");
  end

  // ===========================================================================
  // Room in the FIFO, the staging queue and the ring
  // ===========================================================================

  // The staging queue and the FIFO are counted together, so a record is taken
  // whenever the FIFO would hold it, and the staging queue only bridges the
  // write port of one beat per cycle.
  logic   [  OffsetWidth-1:0] alloc_q;
  logic   [  OffsetWidth-1:0] rptr_q;
  room_t                      room_q       [NumSources+1];
  count_t                     admitted_q;
  logic   [ FifoPtrWidth-1:0] fifo_used;
  logic   [ FifoPtrWidth-1:0] fifo_records;
  logic   [StagePtrWidth-1:0] stage_wr;
  logic   [StagePtrWidth-1:0] stage_rd;
  logic   [StagePtrWidth-1:0] stage_used;
  logic   [StagePtrWidth-1:0] stage_records;
  room_t                      ring_room;
  count_t                     limit;

  assign fifo_used     = alloc_ptr - read_ptr;
  assign fifo_records  = (FifoPtrWidth'(FifoDepth) - fifo_used) >> BeatShift;
  assign stage_used    = stage_wr - stage_rd;
  assign stage_records = StagePtrWidth'(StageDepth) - stage_used;
  assign ring_room     = room_q[admitted_q];

  always_comb begin
    limit = accepting ? AllSources : '0;
    if (fifo_records < FifoPtrWidth'(limit)) begin
      limit = count_t'(fifo_records);
    end
    if (stage_records < StagePtrWidth'(limit)) begin
      limit = count_t'(stage_records);
    end
    if (ring_room < room_t'(limit)) begin
      limit = count_t'(ring_room);
    end
  end

  // ===========================================================================
  // Admission in source order
  // ===========================================================================

  count_t                  rank     [NumSources];
  logic   [NumSources-1:0] admit;
  count_t                  admitted;

  always_comb begin
    rank[0] = '0;
    for (int s = 1; s < NumSources; s++) begin
      rank[s] = rank[s-1] + count_t'(complete[s-1]);
    end
  end

  always_comb begin
    for (int s = 0; s < NumSources; s++) begin
      admit[s] = complete[s] && (rank[s] < limit);
    end
  end

  assign admitted = count_t'($countones(admit));

  // ===========================================================================
  // Ring room of the next cycle
  // ===========================================================================

  // The room of cycle t is that of its own allocation against RPTR of t - 2,
  // modulo the ring size of t. Only the count admitted in t - 1 is unknown a
  // cycle ahead, so a room is registered for every count and the count picks
  // one. The ring keeps one record slot free, so a full ring never shows WPTR
  // equal to RPTR, and an allocation equal to RPTR is an empty ring.
  logic  [OffsetWidth-1:0] next_alloc   [NumSources+1];
  logic  [OffsetWidth-1:0] free_less_one[NumSources+1];
  logic  [  OffsetWidth:0] free_slots   [NumSources+1];
  room_t                   room_next    [NumSources+1];

  always_comb begin
    for (int k = 0; k <= NumSources; k++) begin
      next_alloc[k]    = (alloc_q + (OffsetWidth'(k) << RecordShift)) & mask;
      free_less_one[k] = (rptr_q + ~next_alloc[k]) & mask_next;
      free_slots[k]    = ({1'b0, free_less_one[k]} + 1'b1) >> RecordShift;
      if (free_slots[k] == '0) begin
        room_next[k] = '0;
      end else if (free_slots[k] > (OffsetWidth + 1)'(RoomMax) + 1'b1) begin
        room_next[k] = RoomMax;
      end else begin
        room_next[k] = room_t'(free_slots[k] - 1'b1);
      end
    end
  end

  // RPTR reads zero only from the cycle after the flush of a capture reset,
  // so its copy is cleared by the flush itself. Records are refused in the
  // cycle after any flush, whose room still follows the old allocation.
  logic [OffsetWidth-1:0] alloc_base;

  assign alloc_base = flush ? flush_offset : alloc_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_q    <= '0;
      rptr_q     <= '0;
      room_q     <= '{default: '0};
      admitted_q <= '0;
      alloc_ptr  <= '0;
      drop_count <= '0;
    end else begin
      alloc_q    <= (alloc_base + (OffsetWidth'(admitted) << RecordShift)) & mask;
      rptr_q     <= ring_clear ? '0 : rptr;
      room_q     <= room_next;
      admitted_q <= admitted;
      if (flush) begin
        alloc_ptr <= '0;
      end else begin
        alloc_ptr <= alloc_ptr + (FifoPtrWidth'(admitted) << BeatShift);
      end
      drop_count <= DropCountWidth'($countones(complete) - int'(admitted));
    end
  end

  // ===========================================================================
  // Staging queue
  // ===========================================================================

  record_t stage[StageDepth];
  logic    take;
  logic    second_q;

  // The write port is held while a drain runs, and the flush at its end
  // empties the queue.
  assign take   = (stage_wr != stage_rd) && !second_q && !draining;
  assign queued = stage_wr != stage_rd;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_wr <= '0;
      stage_rd <= '0;
    end else if (flush) begin
      stage_wr <= '0;
      stage_rd <= '0;
    end else begin
      stage_wr <= stage_wr + StagePtrWidth'(admitted);
      if (take) begin
        stage_rd <= stage_rd + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NumSources; s++) begin
      if (admit[s]) begin
        stage[StageAddrWidth'(stage_wr+StagePtrWidth'(rank[s]))] <= records[s];
      end
    end
  end

  // ===========================================================================
  // FIFO write
  // ===========================================================================

  record_t                     head;
  logic    [ FifoPtrWidth-1:0] write_ptr;
  logic    [ CapDataWidth-1:0] second_data_q;
  logic    [FifoAddrWidth-1:0] second_addr_q;

  assign head = stage[stage_rd[StageAddrWidth-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_q   <= 1'b0;
      write_ptr  <= '0;
      commit_ptr <= '0;
    end else begin
      second_q <= take;
      if (flush) begin
        write_ptr  <= '0;
        commit_ptr <= '0;
      end else begin
        if (take) begin
          write_ptr <= write_ptr + FifoPtrWidth'(BeatsPerRecord);
        end
        if (second_q) begin
          commit_ptr <= write_ptr;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      second_data_q <= head.payload;
      second_addr_q <= write_ptr[FifoAddrWidth-1:0] + 1'b1;
    end
  end

  assign write_en   = take || second_q;
  assign write_addr = second_q ? second_addr_q : write_ptr[FifoAddrWidth-1:0];
  assign write_data = second_q ? second_data_q : head.header;
  assign writing    = second_q;

endmodule
