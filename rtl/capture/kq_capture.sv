// =============================================================================
// kq_capture.sv : capture of raw and integrated records to host memory
// =============================================================================

module kq_capture
  import kq_pkg::*;
  import kq_capture_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input time_t now,

    // AXI4 capture master, write only
    output logic [    AxiIdWidth-1:0] m_axi_awid,
    output logic [  CapAddrWidth-1:0] m_axi_awaddr,
    output logic [               7:0] m_axi_awlen,
    output logic [               2:0] m_axi_awsize,
    output logic [               1:0] m_axi_awburst,
    output logic [               3:0] m_axi_awcache,
    output logic [               2:0] m_axi_awprot,
    output logic                      m_axi_awvalid,
    input  logic                      m_axi_awready,
    output logic [  CapDataWidth-1:0] m_axi_wdata,
    output logic [CapDataWidth/8-1:0] m_axi_wstrb,
    output logic                      m_axi_wlast,
    output logic                      m_axi_wvalid,
    input  logic                      m_axi_wready,
    input  logic [    AxiIdWidth-1:0] m_axi_bid,
    input  logic [               1:0] m_axi_bresp,
    input  logic                      m_axi_bvalid,
    output logic                      m_axi_bready,

    // raw samples of the readout inputs, one cycle after the ADC cycle
    input logic [NumInputs-1:0]                                      capture_valid,
    input logic [NumInputs-1:0]                                      capture_last,
    input logic [NumInputs-1:0][    IndexWidth-1:0]                  capture_index,
    input logic [NumInputs-1:0][ResultBitWidth-1:0]                  capture_bit,
    input logic [NumInputs-1:0][      TagWidth-1:0]                  capture_tag,
    input logic [NumInputs-1:0][      AdcLanes-1:0][SampleWidth-1:0] capture_samples,

    // integrated results, in the result write cycle
    kq_result_if.sink results[NumInputs],

    kq_reg_if.slave  regs,
    kq_err_if.source err,

    // interrupt causes 3 to 5
    output logic capture_threshold,
    output logic capture_overflow,
    output logic capture_error
);

  localparam int SumPad = CapDataWidth / 2 - SumWidth;

  // Every burst uses ID 0 and its responses come back in order.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bid;
  assign unused_bid = ^m_axi_bid;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic [   EnableWidth-1:0] enable;
  logic [  CapAddrWidth-1:0] base;
  logic [   OffsetWidth-1:0] mask;
  logic [   OffsetWidth-1:0] mask_next;
  logic [   OffsetWidth-1:0] rptr;
  logic [  RegDataWidth-1:0] threshold;
  logic [   OffsetWidth-1:0] wptr;
  logic                      ring_clear;
  logic                      idle;
  logic                      draining;
  logic                      stopped;
  logic                      capture_reset;
  logic                      clear_stop;
  logic                      overflow_log;
  logic [DropCountWidth-1:0] drop_count;

  kq_cap_regs u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs         (regs),
      .idle         (idle),
      .draining     (draining),
      .stopped      (stopped),
      .wptr         (wptr),
      .ring_clear   (ring_clear),
      .drop_count   (drop_count),
      .enable       (enable),
      .base         (base),
      .mask         (mask),
      .mask_next    (mask_next),
      .rptr         (rptr),
      .threshold    (threshold),
      .capture_reset(capture_reset),
      .clear_stop   (clear_stop),
      .overflow_log (overflow_log)
  );

  // ===========================================================================
  // Record sources
  // ===========================================================================

  logic    [NumSources-1:0] complete;
  record_t                  records  [NumSources];
  logic    [ NumInputs-1:0] raw_open;

  for (genvar i = 0; i < NumInputs; i++) begin : g_raw
    kq_cap_raw #(
        .InputIndex(i)
    ) u_raw (
        .clk         (clk),
        .rst_n       (rst_n),
        .now         (now),
        .enable      (enable[EnableRaw0+i]),
        .sample_valid(capture_valid[i]),
        .sample_last (capture_last[i]),
        .sample_index(capture_index[i]),
        .sample_bit  (capture_bit[i]),
        .sample_tag  (capture_tag[i]),
        .samples     (capture_samples[i]),
        .complete    (complete[SourceRaw0+i]),
        .record      (records[SourceRaw0+i]),
        .open        (raw_open[i])
    );
  end

  for (genvar i = 0; i < NumInputs; i++) begin : g_result
    localparam int Source = SourceResult0 + i;

    assign complete[Source] = results[i].valid && enable[EnableResults];

    always_comb begin
      records[Source] = '0;
      records[Source].header.stamp = now - time_t'(ResultAge);
      records[Source].header.kind = KIND_INTEGRATED;
      records[Source].header.input_index = 1'(i);
      records[Source].header.result_bit = results[i].result_bit;
      records[Source].header.tag = results[i].tag;
      records[Source].header.value = results[i].value;
      records[Source].header.invalid = results[i].invalid;
      records[Source].payload = {
        {SumPad{results[i].sum_q[SumWidth-1]}},
        results[i].sum_q,
        {SumPad{results[i].sum_i[SumWidth-1]}},
        results[i].sum_i
      };
    end
  end

  // ===========================================================================
  // Admission and FIFO
  // ===========================================================================

  logic                     queued;
  logic                     accepting;
  logic                     flush;
  logic [  OffsetWidth-1:0] flush_offset;
  logic                     write_en;
  logic [FifoAddrWidth-1:0] write_addr;
  logic [ CapDataWidth-1:0] write_data;
  logic [ FifoPtrWidth-1:0] commit_ptr;
  logic [ FifoPtrWidth-1:0] alloc_ptr;
  logic                     writing;
  logic                     read_en;
  logic [FifoAddrWidth-1:0] read_addr;
  logic [ FifoPtrWidth-1:0] read_ptr;
  logic [ CapDataWidth-1:0] read_data;
  logic                     read_once_q;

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

  kq_ram_1r1w #(
      .Depth(FifoDepth),
      .Width(CapDataWidth)
  ) u_fifo (
      .clk       (clk),
      .read_en   (read_en),
      .read_addr (read_addr),
      .read_data (read_data),
      .write_en  (write_en),
      .write_addr(write_addr),
      .write_data(write_data)
  );

  // The macro output is unknown until its first read, so WDATA is held at
  // zero until then to leave every port known after reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_once_q <= 1'b0;
    end else if (read_en) begin
      read_once_q <= 1'b1;
    end
  end

  assign m_axi_wdata = read_once_q ? read_data : '0;

  // ===========================================================================
  // Burst engine
  // ===========================================================================

  logic engine_idle;
  logic write_error;

  kq_cap_burst u_burst (
      .clk          (clk),
      .rst_n        (rst_n),
      .base         (base),
      .mask         (mask),
      .capture_reset(capture_reset),
      .clear_stop   (clear_stop),
      .commit_ptr   (commit_ptr),
      .read_en      (read_en),
      .read_addr    (read_addr),
      .read_ptr     (read_ptr),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .wptr         (wptr),
      .ring_clear   (ring_clear),
      .accepting    (accepting),
      .flush        (flush),
      .flush_offset (flush_offset),
      .draining     (draining),
      .stopped      (stopped),
      .write_error  (write_error),
      .engine_idle  (engine_idle)
  );

  assign m_axi_awid = '0;
  assign m_axi_awsize = AxiSizeBeat;
  assign m_axi_awburst = AxiBurstIncr;
  assign m_axi_awcache = AxiCache;
  assign m_axi_awprot = AxiProt;

  // ===========================================================================
  // Status
  // ===========================================================================

  // A capture reset shows as busy from the cycle it is seen, before the drain
  // state follows.
  assign idle = engine_idle && (alloc_ptr == read_ptr) && !writing && !queued &&
      (raw_open == '0) && !capture_reset;

  // ===========================================================================
  // Log events and interrupt causes
  // ===========================================================================

  logic [OffsetWidth-1:0] held_q;
  logic                   overflow_wait_q;
  logic                   emit_overflow;

  // A write error and an overflow in one cycle go to the log one after the
  // other, the write error first. A THRESHOLD of zero keeps the threshold
  // cause low, so IRQ_STATUS still reads zero after reset.
  assign emit_overflow = (overflow_log || overflow_wait_q) && !write_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q            <= '0;
      overflow_wait_q   <= 1'b0;
      capture_threshold <= 1'b0;
      capture_overflow  <= 1'b0;
      capture_error     <= 1'b0;
      err.valid         <= 1'b0;
      err.code          <= ERR_NONE;
      err.detail        <= '0;
    end else begin
      held_q            <= (wptr - rptr) & mask;
      capture_threshold <= (threshold != '0) && (held_q >= threshold);
      capture_overflow  <= drop_count != '0;
      capture_error     <= write_error;
      overflow_wait_q   <= (overflow_log || overflow_wait_q) && write_error;
      err.valid         <= write_error || emit_overflow;
      err.code          <= write_error ? ERR_CAPTURE_WRITE : ERR_CAPTURE_OVERFLOW;
      err.detail        <= '0;
    end
  end

endmodule
