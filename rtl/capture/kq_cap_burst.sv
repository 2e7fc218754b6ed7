// =============================================================================
// kq_cap_burst.sv : capture burst engine, write pointer and drain
// =============================================================================

module kq_cap_burst
  import kq_pkg::*;
  import kq_capture_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ring settings and commands, commands seen in C+2
    input logic [CapAddrWidth-1:0] base,
    input logic [ OffsetWidth-1:0] mask,
    input logic                    capture_reset,
    input logic                    clear_stop,

    // FIFO
    input  logic [ FifoPtrWidth-1:0] commit_ptr,
    output logic                     read_en,
    output logic [FifoAddrWidth-1:0] read_addr,
    output logic [ FifoPtrWidth-1:0] read_ptr,

    // AXI4 write channels, data from the FIFO read port
    output logic [  CapAddrWidth-1:0] m_axi_awaddr,
    output logic [               7:0] m_axi_awlen,
    output logic                      m_axi_awvalid,
    input  logic                      m_axi_awready,
    output logic [CapDataWidth/8-1:0] m_axi_wstrb,
    output logic                      m_axi_wlast,
    output logic                      m_axi_wvalid,
    input  logic                      m_axi_wready,
    input  logic [               1:0] m_axi_bresp,
    input  logic                      m_axi_bvalid,
    output logic                      m_axi_bready,

    // engine state
    output logic [OffsetWidth-1:0] wptr,
    output logic                   ring_clear,
    output logic                   accepting,
    output logic                   flush,
    output logic [OffsetWidth-1:0] flush_offset,
    output logic                   draining,
    output logic                   stopped,
    output logic                   write_error,
    output logic                   engine_idle
);

  localparam int BoundaryBeatWidth = BoundaryBits - BeatOffsetBits + 1;
  localparam logic [BoundaryBeatWidth-1:0] BoundaryBeats =
      BoundaryBeatWidth'(BoundaryBytes / BeatBytes);
  localparam logic [BurstPtrWidth-1:0] SlotsFull = BurstPtrWidth'(MaxBursts);
  localparam logic [FifoPtrWidth-1:0] BurstLimit = FifoPtrWidth'(MaxBurstBeats);

  typedef logic [BurstPtrWidth-1:0] burst_ptr_t;
  typedef logic [$clog2(MaxBurstBeats)-1:0] burst_len_t;

  // ===========================================================================
  // Drain and stop
  // ===========================================================================

  logic       aw_valid_q;
  logic       w_valid_q;
  logic       drain_q;
  logic       stop_q;
  logic       reset_q;
  logic       flush_q;
  logic       start_drain;
  logic       quiet;
  logic       finish;
  logic       final_reset;
  logic       b_fire;
  logic       b_retire;
  logic       b_okay;
  burst_ptr_t plan_idx;
  burst_ptr_t aw_idx;
  burst_ptr_t w_idx;
  burst_ptr_t b_idx;

  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign b_retire = b_fire && (b_idx != aw_idx);
  assign b_okay = m_axi_bresp == AxiRespOkay;
  assign write_error = b_retire && !b_okay && !stop_q;
  assign start_drain = capture_reset || write_error;

  // The drain ends in the cycle its last handshake completes, so the next
  // cycle is free for register writes. A capture reset in that cycle keeps the
  // drain open one more cycle, so its own clean-up is not lost. A payload the
  // staging queue writes into the FIFO does not hold the drain open, because
  // the flush discards it.
  assign quiet = (!aw_valid_q || m_axi_awready) && (!w_valid_q || m_axi_wready) &&
      (w_idx == aw_idx) && ((b_idx == aw_idx) || (b_retire && (b_idx + 1'b1 == aw_idx)));
  assign finish = drain_q && quiet && !capture_reset;
  assign final_reset = finish && reset_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_q <= 1'b0;
      stop_q  <= 1'b0;
      reset_q <= 1'b0;
      flush_q <= 1'b0;
    end else begin
      flush_q <= finish;
      if (start_drain) begin
        drain_q <= 1'b1;
      end else if (finish) begin
        drain_q <= 1'b0;
      end
      if (capture_reset) begin
        reset_q <= 1'b1;
      end else if (finish) begin
        reset_q <= 1'b0;
      end
      if (write_error) begin
        stop_q <= 1'b1;
      end else if (clear_stop || final_reset) begin
        stop_q <= 1'b0;
      end
    end
  end

  // The admission computes its ring room a cycle ahead, from the allocation
  // before the flush, so records are refused for one more cycle after it.
  assign accepting     = !drain_q && !stop_q && !flush_q;
  assign flush         = finish;
  assign ring_clear    = final_reset;
  assign flush_offset  = reset_q ? '0 : wptr;
  assign draining      = drain_q;
  assign stopped       = stop_q;
  assign engine_idle   = !drain_q && !aw_valid_q && !w_valid_q && (plan_idx == b_idx);

  // The valids are masked while rst_n is low, because the flops keep their old
  // value until the first reset edge. Every response is taken outside reset,
  // so BREADY is rst_n itself and follows it in the same cycle.
  assign m_axi_awvalid = aw_valid_q && rst_n;
  assign m_axi_wvalid  = w_valid_q && rst_n;
  assign m_axi_bready  = rst_n;

  // ===========================================================================
  // Burst planner
  // ===========================================================================

  logic       [     CapAddrWidth-1:0] desc_addr   [MaxBursts];
  burst_len_t                         desc_len    [MaxBursts];
  logic       [     FifoPtrWidth-1:0] plan_ptr;
  logic       [      OffsetWidth-1:0] plan_offset;
  logic       [     FifoPtrWidth-1:0] available;
  logic       [BoundaryBeatWidth-1:0] to_boundary;
  logic       [     FifoPtrWidth-1:0] beats;
  logic                               plan;
  logic       [      OffsetWidth-1:0] plan_bytes;

  // Rings are at least 4 KB and aligned to their size, so the 4 KB limit also
  // keeps a burst from running past the ring end.
  assign available = commit_ptr - plan_ptr;
  assign to_boundary = BoundaryBeats -
      BoundaryBeatWidth'(plan_offset[BoundaryBits-1:BeatOffsetBits]);

  always_comb begin
    beats = (available < BurstLimit) ? available : BurstLimit;
    if (BoundaryBeatWidth'(beats) > to_boundary) begin
      beats = FifoPtrWidth'(to_boundary);
    end
  end

  assign plan = accepting && (available != '0) && ((plan_idx - b_idx) != SlotsFull);
  assign plan_bytes = plan ? OffsetWidth'(beats) << BeatOffsetBits : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_idx    <= '0;
      plan_ptr    <= '0;
      plan_offset <= '0;
    end else if (finish) begin
      plan_idx    <= '0;
      plan_ptr    <= '0;
      plan_offset <= reset_q ? '0 : wptr;
    end else begin
      plan_offset <= (plan_offset + plan_bytes) & mask;
      if (plan) begin
        plan_idx <= plan_idx + 1'b1;
        plan_ptr <= plan_ptr + beats;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (plan) begin
      desc_addr[plan_idx[BurstIdWidth-1:0]] <= base | CapAddrWidth'(plan_offset);
      desc_len[plan_idx[BurstIdWidth-1:0]]  <= burst_len_t'(beats - 1'b1);
    end
  end

  // ===========================================================================
  // Address channel
  // ===========================================================================

  logic aw_load;

  // No address is offered from the cycle a drain starts, but an address
  // already offered stays until it is accepted.
  assign aw_load = (!aw_valid_q || m_axi_awready) && (aw_idx != plan_idx) && !drain_q &&
      !start_drain;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_idx       <= '0;
      aw_valid_q   <= 1'b0;
      m_axi_awaddr <= '0;
      m_axi_awlen  <= '0;
    end else if (finish) begin
      aw_idx     <= '0;
      aw_valid_q <= 1'b0;
    end else if (aw_load) begin
      aw_idx       <= aw_idx + 1'b1;
      aw_valid_q   <= 1'b1;
      m_axi_awaddr <= desc_addr[aw_idx[BurstIdWidth-1:0]];
      m_axi_awlen  <= 8'(desc_len[aw_idx[BurstIdWidth-1:0]]);
    end else if (m_axi_awready) begin
      aw_valid_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Data channel
  // ===========================================================================

  logic       w_load;
  logic       w_blank;
  logic       w_last;
  burst_len_t beat_q;

  // Beats follow an address once it is offered. In a drain the remaining beats
  // of every offered burst go out with no byte enabled and leave the FIFO alone.
  assign w_load = (!w_valid_q || m_axi_wready) && (w_idx != aw_idx);
  assign w_blank = drain_q || start_drain;
  assign w_last = beat_q == desc_len[w_idx[BurstIdWidth-1:0]];

  assign read_en = w_load && !w_blank;
  assign read_addr = read_ptr[FifoAddrWidth-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_idx       <= '0;
      beat_q      <= '0;
      read_ptr    <= '0;
      w_valid_q   <= 1'b0;
      m_axi_wlast <= 1'b0;
      m_axi_wstrb <= '0;
    end else if (finish) begin
      w_idx       <= '0;
      beat_q      <= '0;
      read_ptr    <= '0;
      w_valid_q   <= 1'b0;
      m_axi_wlast <= 1'b0;
    end else if (w_load) begin
      w_valid_q   <= 1'b1;
      m_axi_wlast <= w_last;
      m_axi_wstrb <= w_blank ? '0 : '1;
      if (read_en) begin
        read_ptr <= read_ptr + 1'b1;
      end
      if (w_last) begin
        beat_q <= '0;
        w_idx  <= w_idx + 1'b1;
      end else begin
        beat_q <= beat_q + 1'b1;
      end
    end else if (m_axi_wready) begin
      w_valid_q   <= 1'b0;
      m_axi_wlast <= 1'b0;
    end
  end

  // ===========================================================================
  // Responses and write pointer
  // ===========================================================================

  logic                   advance;
  logic [OffsetWidth-1:0] advance_bytes;

  // Responses are in order because every burst uses ID 0. A response in a
  // drain or stop never moves the pointer, since the records behind it may
  // have gone out with no byte enabled.
  assign advance = b_retire && b_okay && !drain_q && !stop_q;
  assign advance_bytes = advance ?
      OffsetWidth'({1'b0, desc_len[b_idx[BurstIdWidth-1:0]]} + 1'b1) << BeatOffsetBits : '0;

  // The ring offsets are masked in every cycle, so a smaller SIZE written
  // while idle folds them into the new ring.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_idx <= '0;
      wptr  <= '0;
    end else begin
      if (finish) begin
        b_idx <= '0;
      end else if (b_retire) begin
        b_idx <= b_idx + 1'b1;
      end
      if (final_reset) begin
        wptr <= '0;
      end else begin
        wptr <= (wptr + advance_bytes) & mask;
      end
    end
  end

endmodule
