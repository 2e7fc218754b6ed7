// =============================================================================
// kq_capture_chk.sv : bound assertions for kq_capture
// =============================================================================

module kq_capture_chk
  import kq_pkg::*;
  import kq_capture_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // master port
    input logic [    AxiIdWidth-1:0] m_axi_awid,
    input logic [  CapAddrWidth-1:0] m_axi_awaddr,
    input logic [               7:0] m_axi_awlen,
    input logic [               2:0] m_axi_awsize,
    input logic [               1:0] m_axi_awburst,
    input logic [               3:0] m_axi_awcache,
    input logic [               2:0] m_axi_awprot,
    input logic                      m_axi_awvalid,
    input logic                      m_axi_awready,
    input logic [  CapDataWidth-1:0] m_axi_wdata,
    input logic [CapDataWidth/8-1:0] m_axi_wstrb,
    input logic                      m_axi_wlast,
    input logic                      m_axi_wvalid,
    input logic                      m_axi_wready,
    input logic [               1:0] m_axi_bresp,
    input logic                      m_axi_bvalid,
    input logic                      m_axi_bready,

    // engine state
    input logic [ FifoPtrWidth-1:0] alloc_ptr,
    input logic [ FifoPtrWidth-1:0] write_ptr,
    input logic [ FifoPtrWidth-1:0] read_ptr,
    input logic [ FifoPtrWidth-1:0] commit_ptr,
    input logic [BurstPtrWidth-1:0] plan_idx,
    input logic [BurstPtrWidth-1:0] aw_idx,
    input logic [BurstPtrWidth-1:0] w_idx,
    input logic [BurstPtrWidth-1:0] b_idx,
    input logic [  OffsetWidth-1:0] wptr,
    input logic [  OffsetWidth-1:0] mask,
    input logic [ CapAddrWidth-1:0] base,
    input logic                     draining,
    input logic                     capture_reset,
    input logic                     reset_done
);

  localparam int CountWidth = 8;
  localparam int QueueDepth = 8;
  localparam int QueueWidth = $clog2(QueueDepth);

  typedef logic [CountWidth-1:0] count_t;

  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire  = m_axi_wvalid && m_axi_wready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;

  // Values of the previous cycles, valid once the reset has been left for as
  // many cycles.
  logic                   settled_q;
  logic                   settled_2q;
  logic [OffsetWidth-1:0] wptr_q;
  logic [OffsetWidth-1:0] mask_q;
  logic [OffsetWidth-1:0] mask_2q;
  logic                   okay_q;
  logic                   reset_done_q;
  logic                   draining_q;
  logic                   capture_reset_q;
  logic                   aw_held_q;
  logic                   w_held_q;

  always_ff @(posedge clk) begin
    settled_q       <= rst_n;
    settled_2q      <= settled_q && rst_n;
    wptr_q          <= wptr;
    mask_q          <= mask;
    mask_2q         <= mask_q;
    okay_q          <= b_fire && m_axi_bresp == AxiRespOkay && !draining;
    reset_done_q    <= reset_done;
    draining_q      <= draining;
    capture_reset_q <= capture_reset;
    aw_held_q       <= m_axi_awvalid && !m_axi_awready;
    w_held_q        <= m_axi_wvalid && !m_axi_wready;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Reset
  // ===========================================================================

  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |-> !m_axi_awvalid && !m_axi_wvalid)
  else $error("kq_capture_chk: valid asserted in reset");

  a_reset_bready :
  assert property (disable iff (1'b0) !rst_n |-> !m_axi_bready)
  else $error("kq_capture_chk: BREADY high in reset");

  // ===========================================================================
  // Handshake stability
  // ===========================================================================

  a_aw_stable :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache,
       m_axi_awprot}
  ))
  else $error("kq_capture_chk: address dropped or changed before AWREADY");

  a_w_stable :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("kq_capture_chk: beat dropped or changed before WREADY");

  a_bready_high :
  assert property (disable iff (1'b0) rst_n |-> m_axi_bready)
  else $error("kq_capture_chk: BREADY low outside reset");

  // ===========================================================================
  // Burst shape
  // ===========================================================================

  a_aw_shape :
  assert property (m_axi_awvalid |-> m_axi_awsize == AxiSizeBeat && m_axi_awburst == AxiBurstIncr &&
                   m_axi_awlen < 8'(MaxBurstBeats) && m_axi_awaddr[BeatOffsetBits:0] == '0)
  else $error("kq_capture_chk: burst size, type, length or alignment wrong");

  // BASE and SIZE are locked while a burst is outstanding, so every address
  // lies in the ring that holds at its offer.
  a_aw_in_ring :
  assert property (m_axi_awvalid |->
      m_axi_awaddr[CapAddrWidth-1:OffsetWidth] == base[CapAddrWidth-1:OffsetWidth] &&
      (m_axi_awaddr[OffsetWidth-1:0] & ~mask) == (base[OffsetWidth-1:0] & ~mask))
  else $error("kq_capture_chk: burst at %h outside the ring at %h", m_axi_awaddr, base);

  a_aw_4k :
  assert property (m_axi_awvalid |->
      (int'(m_axi_awaddr[BoundaryBits-1:0]) + (int'(m_axi_awlen) + 1) * BeatBytes) <=
      BoundaryBytes)
  else $error("kq_capture_chk: burst at %h crosses 4 KB", m_axi_awaddr);

  // ===========================================================================
  // Address, data and response order
  // ===========================================================================

  // A small model counts accepted addresses, finished data bursts and
  // responses, and keeps the lengths of the addresses in flight.
  count_t       aw_count;
  count_t       w_count;
  count_t       b_count;
  logic   [7:0] beat_count;
  logic   [7:0] lengths    [QueueDepth];
  logic   [7:0] w_length;
  logic         w_known;

  assign w_known  = (w_count != aw_count) || m_axi_awvalid;
  assign w_length = (w_count != aw_count) ? lengths[w_count[QueueWidth-1:0]] : m_axi_awlen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count   <= '0;
      w_count    <= '0;
      b_count    <= '0;
      beat_count <= '0;
    end else begin
      if (aw_fire) begin
        lengths[aw_count[QueueWidth-1:0]] <= m_axi_awlen;
        aw_count <= aw_count + 1'b1;
      end
      if (w_fire) begin
        if (m_axi_wlast) begin
          beat_count <= '0;
          w_count    <= w_count + 1'b1;
        end else begin
          beat_count <= beat_count + 1'b1;
        end
      end
      if (b_fire) begin
        b_count <= b_count + 1'b1;
      end
    end
  end

  a_w_after_aw :
  assert property (m_axi_wvalid |-> w_known && count_t'(aw_count - w_count) <= count_t'(MaxBursts))
  else $error("kq_capture_chk: beat offered with no address offered for its burst");

  a_wlast_exact :
  assert property (w_fire |-> m_axi_wlast == (beat_count == w_length))
  else $error("kq_capture_chk: WLAST on beat %0d of a %0d-beat burst", beat_count, w_length + 1);

  a_in_flight :
  assert property (count_t'(aw_count - b_count) <= count_t'(MaxBursts))
  else $error("kq_capture_chk: more than %0d bursts in flight", MaxBursts);

  a_b_after_burst :
  assert property (b_fire |-> b_count != aw_count && b_count != w_count)
  else $error("kq_capture_chk: response with no finished burst");

  // ===========================================================================
  // FIFO and burst slots
  // ===========================================================================

  typedef logic [FifoPtrWidth-1:0] fifo_ptr_t;
  typedef logic [BurstPtrWidth-1:0] burst_ptr_t;

  a_fifo_bounds :
  assert property (fifo_ptr_t'(alloc_ptr - read_ptr) <= fifo_ptr_t'(FifoDepth) &&
                   fifo_ptr_t'(alloc_ptr - write_ptr) <= fifo_ptr_t'(alloc_ptr - read_ptr) &&
                   fifo_ptr_t'(write_ptr - commit_ptr) <= fifo_ptr_t'(BeatsPerRecord))
  else $error("kq_capture_chk: FIFO pointers out of order");

  a_slot_order :
  assert property (burst_ptr_t'(plan_idx - b_idx) <= burst_ptr_t'(MaxBursts) &&
                   burst_ptr_t'(aw_idx - b_idx) <= burst_ptr_t'(plan_idx - b_idx) &&
                   burst_ptr_t'(w_idx - b_idx) <= burst_ptr_t'(aw_idx - b_idx))
  else $error("kq_capture_chk: burst slots out of order");

  // ===========================================================================
  // Write pointer and drain
  // ===========================================================================

  a_wptr_in_ring :
  assert property (settled_q |-> (wptr & ~mask_q) == '0 && wptr[$clog2(RecordBytes)-1:0] == '0)
  else $error("kq_capture_chk: WPTR %h outside the ring or not on a record", wptr);

  a_wptr_okay :
  assert property (settled_2q && wptr != wptr_q |-> reset_done_q || mask_q != mask_2q || okay_q)
  else $error("kq_capture_chk: WPTR moved without an OKAY response");

  a_no_aw_in_drain :
  assert property (settled_q && m_axi_awvalid && !aw_held_q |-> !draining_q && !capture_reset_q)
  else $error("kq_capture_chk: address offered in a drain");

  a_blank_in_drain :
  assert property (settled_q && m_axi_wvalid && draining_q && !w_held_q |-> m_axi_wstrb == '0)
  else $error("kq_capture_chk: beat with bytes enabled in a drain");

endmodule

bind kq_capture kq_capture_chk u_kq_capture_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .alloc_ptr    (alloc_ptr),
    .write_ptr    (u_admit.write_ptr),
    .read_ptr     (read_ptr),
    .commit_ptr   (commit_ptr),
    .plan_idx     (u_burst.plan_idx),
    .aw_idx       (u_burst.aw_idx),
    .w_idx        (u_burst.w_idx),
    .b_idx        (u_burst.b_idx),
    .wptr         (wptr),
    .mask         (mask),
    .base         (base),
    .draining     (draining),
    .capture_reset(capture_reset),
    .reset_done   (u_burst.final_reset)
);
