// =============================================================================
// kq_cap_rule_chk.sv : capture admission, WPTR and idle against their rules
// =============================================================================

module kq_cap_rule_chk
  import kq_pkg::*;
  import kq_capture_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // master port
    input logic [               7:0] m_axi_awlen,
    input logic                      m_axi_awvalid,
    input logic                      m_axi_awready,
    input logic [CapDataWidth/8-1:0] m_axi_wstrb,
    input logic                      m_axi_wvalid,
    input logic                      m_axi_wready,
    input logic [               1:0] m_axi_bresp,
    input logic                      m_axi_bvalid,
    input logic                      m_axi_bready,

    // records, ring and engine state
    input logic [    NumSources-1:0] complete,
    input logic [DropCountWidth-1:0] drop_count,
    input logic                      accepting,
    input logic                      draining,
    input logic                      stopped,
    input logic                      flush,
    input logic [   OffsetWidth-1:0] mask,
    input logic [   OffsetWidth-1:0] rptr,
    input logic [   OffsetWidth-1:0] wptr,
    input logic [     NumInputs-1:0] raw_open,
    input logic                      capture_reset,
    input logic                      idle
);

  localparam int CountWidth = 32;
  localparam int FifoRecords = FifoDepth / BeatsPerRecord;
  localparam int StageRecords = 8;
  localparam int RecordShift = $clog2(RecordBytes);
  localparam int BeatShift = $clog2(BeatBytes);
  localparam int LenQueueDepth = 2 * MaxBursts;

  typedef logic [CountWidth-1:0] count_t;

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  logic aw_fire;
  logic b_fire;
  logic w_offer;
  logic w_held_q;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;

  // A beat is first offered in the cycle WVALID rises or the cycle after a
  // handshake with WVALID still high.
  assign w_offer = m_axi_wvalid && !w_held_q && m_axi_wstrb != '0;

  // ===========================================================================
  // Reference of the admission rule
  // ===========================================================================

  count_t                   admitted_total_q;
  count_t                   beats_offered_q;
  count_t                   staged_q;
  logic                     header_q;
  logic   [OffsetWidth-1:0] alloc_q;
  logic   [OffsetWidth-1:0] rptr_q;
  logic   [OffsetWidth-1:0] rptr_2q;
  logic                     reset_pending_q;
  logic                     settled_q;
  logic                     settled_2q;

  count_t                   beats_offered;
  count_t                   held;
  logic   [OffsetWidth-1:0] ring_held;
  logic   [OffsetWidth-1:0] ring_spare;
  count_t                   ring_free;
  count_t                   limit;
  count_t                   completed;
  count_t                   admitted;
  logic                     header;
  logic                     reset_flush;

  // A flush ends a capture reset if one was seen since the last flush.
  assign reset_flush   = flush && reset_pending_q;
  assign beats_offered = beats_offered_q + count_t'(w_offer);
  assign held          = admitted_total_q - (beats_offered >> 1);
  assign ring_held     = (alloc_q - rptr_2q) & mask;
  assign ring_spare    = mask - OffsetWidth'(RecordBytes - 1);
  assign ring_free     = ring_held > ring_spare ? '0 :
      count_t'((ring_spare - ring_held) >> RecordShift);
  assign completed     = count_t'($countones(complete));
  assign header        = staged_q != '0 && !header_q && !draining;

  always_comb begin
    limit = accepting ? count_t'(NumSources) : '0;
    if (count_t'(FifoRecords) - held < limit) limit = count_t'(FifoRecords) - held;
    if (count_t'(StageRecords) - staged_q < limit) limit = count_t'(StageRecords) - staged_q;
    if (ring_free < limit) limit = ring_free;
    admitted = (completed < limit) ? completed : limit;
  end

  always_ff @(posedge clk) begin
    settled_q  <= rst_n;
    settled_2q <= settled_q && rst_n;
    w_held_q   <= m_axi_wvalid && !m_axi_wready;
    if (reset_flush) begin
      rptr_q  <= '0;
      rptr_2q <= '0;
    end else begin
      rptr_q  <= rptr;
      rptr_2q <= rptr_q;
    end
    if (!rst_n) begin
      reset_pending_q <= 1'b0;
    end else if (capture_reset) begin
      reset_pending_q <= 1'b1;
    end else if (flush) begin
      reset_pending_q <= 1'b0;
    end
    if (!rst_n) begin
      admitted_total_q <= '0;
      beats_offered_q  <= '0;
      staged_q         <= '0;
      header_q         <= 1'b0;
      alloc_q          <= '0;
    end else if (flush) begin
      admitted_total_q <= '0;
      beats_offered_q  <= '0;
      staged_q         <= '0;
      header_q         <= 1'b0;
      alloc_q          <= reset_flush ? '0 : wptr;
    end else begin
      admitted_total_q <= admitted_total_q + admitted;
      beats_offered_q  <= beats_offered;
      staged_q         <= staged_q + admitted - count_t'(header);
      header_q         <= header;
      alloc_q          <= (alloc_q + (OffsetWidth'(admitted) << RecordShift)) & mask;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The ring rule takes RPTR of two cycles before and the ring size of the
  // cycle itself, except that a capture reset counts its clear of RPTR from
  // the cycle its drain ends. A whole record slot stays free even when RPTR
  // is not on a record boundary.
  a_admission :
  assert property (settled_2q |=> drop_count == DropCountWidth'($past(completed - admitted)))
  else $error("kq_cap_rule_chk: %0d records dropped, the rule drops %0d", drop_count,
              $past(completed - admitted));

  // ===========================================================================
  // WPTR after each response
  // ===========================================================================

  logic   [            7:0] lengths [LenQueueDepth];
  count_t                   aw_count_q;
  count_t                   b_count_q;
  logic   [OffsetWidth-1:0] wptr_expected;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      aw_count_q <= '0;
      b_count_q  <= '0;
    end else begin
      if (aw_fire) begin
        lengths[aw_count_q[$clog2(LenQueueDepth)-1:0]] <= m_axi_awlen;
        aw_count_q <= aw_count_q + 1'b1;
      end
      if (b_fire && b_count_q != aw_count_q) begin
        b_count_q <= b_count_q + 1'b1;
      end
    end
  end

  assign wptr_expected = (wptr + ((OffsetWidth'(lengths[b_count_q[$clog2(LenQueueDepth)-1:0]]) +
      1'b1) << BeatShift)) & mask;

  a_wptr_step :
  assert property (b_fire && b_count_q != aw_count_q && m_axi_bresp == AxiRespOkay &&
                   !draining && !stopped && !flush && $stable(mask)
                   |=> wptr == $past(wptr_expected))
  else $error("kq_cap_rule_chk: WPTR %h after a response, expected %h", wptr,
              $past(wptr_expected));

  a_wptr_hold :
  assert property (!(b_fire && m_axi_bresp == AxiRespOkay) && !flush && $stable(mask)
                   |=> $stable(wptr))
  else $error("kq_cap_rule_chk: WPTR moved without a response");

  // ===========================================================================
  // Pointers after a drain
  // ===========================================================================

  a_reset_empties_ring :
  assert property (reset_flush |=> wptr == '0 && rptr == '0)
  else $error("kq_cap_rule_chk: WPTR %h RPTR %h after a capture reset", wptr, rptr);

  a_stop_keeps_pointers :
  assert property (flush && !reset_pending_q && $stable(mask) |=> $stable(wptr) && $stable(rptr))
  else $error("kq_cap_rule_chk: pointers moved at the end of an error drain");

  // ===========================================================================
  // Idle status
  // ===========================================================================

  count_t records_answered_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      records_answered_q <= '0;
    end else if (b_fire && b_count_q != aw_count_q) begin
      records_answered_q <= records_answered_q +
          ((count_t'(lengths[b_count_q[$clog2(LenQueueDepth)-1:0]]) + 1'b1) >> 1);
    end
  end

  // The reset pulse is the command as the engine sees it, two cycles after
  // its acceptance.
  a_idle :
  assert property (settled_q |-> idle == (!draining && !capture_reset && raw_open == '0 &&
                                          records_answered_q == admitted_total_q))
  else $error("kq_cap_rule_chk: idle %0d against the rule", idle);

endmodule

bind kq_capture kq_cap_rule_chk u_kq_cap_rule_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .complete     (complete),
    .drop_count   (drop_count),
    .accepting    (accepting),
    .draining     (draining),
    .stopped      (stopped),
    .flush        (flush),
    .mask         (mask),
    .rptr         (rptr),
    .wptr         (wptr),
    .raw_open     (raw_open),
    .capture_reset(capture_reset),
    .idle         (idle)
);
