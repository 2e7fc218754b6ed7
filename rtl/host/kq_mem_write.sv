// =============================================================================
// kq_mem_write.sv : AXI4 write channels, line gathering and B responses
// =============================================================================

module kq_mem_write
  import kq_pkg::*;
#(
    parameter int IdWidth    = 4,
    parameter int DataWidth  = 64,
    parameter int LenWidth   = 8,
    parameter int SizeWidth  = 3,
    parameter int BurstWidth = 2,
    parameter int RespWidth  = 2,
    parameter int NumTargets = NumChannels + 1 + NumInputs,
    parameter int MaxBursts  = 4,

    localparam int StrbWidth     = DataWidth / 8,
    localparam int BurstTagWidth = $clog2(MaxBursts),
    localparam int LineBytes     = LineWidth / 8
) (
    input logic clk,
    input logic rst_n,

    input  logic [     IdWidth-1:0] s_axi_awid,
    input  logic [MemAddrWidth-1:0] s_axi_awaddr,
    input  logic [    LenWidth-1:0] s_axi_awlen,
    input  logic [   SizeWidth-1:0] s_axi_awsize,
    input  logic [  BurstWidth-1:0] s_axi_awburst,
    input  logic                    s_axi_awvalid,
    output logic                    s_axi_awready,
    input  logic [   DataWidth-1:0] s_axi_wdata,
    input  logic [   StrbWidth-1:0] s_axi_wstrb,
    input  logic                    s_axi_wlast,
    input  logic                    s_axi_wvalid,
    output logic                    s_axi_wready,
    output logic [     IdWidth-1:0] s_axi_bid,
    output logic [   RespWidth-1:0] s_axi_bresp,
    output logic                    s_axi_bvalid,
    input  logic                    s_axi_bready,

    // line operations
    output logic                        op_valid,
    input  logic                        op_taken,
    output logic                        op_memory,
    output logic                        op_bad,
    output logic                        op_full,
    output logic [      NumTargets-1:0] op_target,
    output logic [MemLineAddrWidth-1:0] op_line,
    output logic [       LineWidth-1:0] op_data,
    output logic [       LineBytes-1:0] op_strobe,
    output logic [  ErrDetailWidth-1:0] op_detail,
    output logic [   BurstTagWidth-1:0] op_tag,
    output logic                        op_last,

    // completed line operations
    input  logic                     done_valid,
    input  logic [BurstTagWidth-1:0] done_tag,
    input  logic [    RespWidth-1:0] done_resp,
    input  logic                     done_log,
    output logic                     done_logged
);

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  localparam int CountWidth = $clog2(MaxBursts + 1);
  localparam int BeatSizeWidth = 2;
  localparam logic [SizeWidth-1:0] MaxSize = SizeWidth'($clog2(StrbWidth));
  localparam int WriteBufferDepth = 4;
  localparam int PendingWidth = 3;

  localparam logic [BurstWidth-1:0] BurstFixed = 2'b00;
  localparam logic [BurstWidth-1:0] BurstIncr = 2'b01;
  localparam logic [RespWidth-1:0] RespOkay = 2'b00;

  typedef struct packed {
    logic [BurstTagWidth-1:0] tag;
    logic [MemAddrWidth-1:0]  addr;
    logic [LenWidth-1:0]      len;
    logic [BeatSizeWidth-1:0] size;
    logic                     fixed;
    logic                     bad;
  } write_burst_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [StrbWidth-1:0] strobe;
  } write_beat_t;

  // ===========================================================================
  // Signals
  // ===========================================================================

  logic                             awready_q;
  logic                             bvalid_q;
  logic                             aw_fire;
  logic                             w_fire;
  logic                             b_fire;
  logic         [   CountWidth-1:0] write_outstanding;
  logic         [   CountWidth-1:0] write_outstanding_next;
  logic         [BurstTagWidth-1:0] write_tag;

  logic                             aw_bad;
  write_burst_t                     aw_in;
  write_burst_t                     aw_head;
  logic                             aw_empty;
  logic                             aw_pop;
  write_beat_t                      w_in;
  write_beat_t                      w_head;
  logic                             w_full;
  logic                             w_empty;
  logic                             w_pop;

  logic         [      IdWidth-1:0] track_id               [MaxBursts];
  logic         [    RespWidth-1:0] track_resp             [MaxBursts];
  logic         [ PendingWidth-1:0] track_pending          [MaxBursts];
  logic         [    MaxBursts-1:0] track_issued;
  logic         [    MaxBursts-1:0] track_logged;
  logic         [BurstTagWidth-1:0] track_head;
  logic                             track_ready;
  logic                             b_load;

  // ===========================================================================
  // Address and data channels
  // ===========================================================================

  assign aw_fire = s_axi_awvalid && s_axi_awready;
  assign w_fire = s_axi_wvalid && s_axi_wready;
  assign b_fire = s_axi_bvalid && s_axi_bready;

  assign write_outstanding_next = write_outstanding + CountWidth'(aw_fire) - CountWidth'(b_fire);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_outstanding <= '0;
      write_tag         <= '0;
      awready_q         <= 1'b0;
    end else begin
      write_outstanding <= write_outstanding_next;
      write_tag         <= write_tag + BurstTagWidth'(aw_fire);
      awready_q         <= (write_outstanding_next < CountWidth'(MaxBursts));
    end
  end

  // Readies and valids are masked while rst_n is low, because the flops keep
  // their old value until the first reset edge.
  assign s_axi_awready = awready_q && rst_n;
  assign s_axi_wready = !w_full && rst_n;
  assign s_axi_bvalid = bvalid_q && rst_n;

  // WRAP, the reserved burst type and beats wider than the bus are answered
  // with SLVERR and never reach a target.
  assign aw_bad = (s_axi_awburst != BurstFixed && s_axi_awburst != BurstIncr) ||
      (s_axi_awsize > MaxSize);

  assign aw_in = '{
          tag: write_tag,
          addr: s_axi_awaddr,
          len: s_axi_awlen,
          size: s_axi_awsize[BeatSizeWidth-1:0],
          fixed: (s_axi_awburst == BurstFixed),
          bad: aw_bad
      };

  assign w_in = '{data: s_axi_wdata, strobe: s_axi_wstrb};

  // The burst counter bounds the address queue, so it never fills.
  /* verilator lint_off PINCONNECTEMPTY */
  kq_fifo #(
      .Width($bits(write_burst_t)),
      .Depth(MaxBursts)
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_fire),
      .push_data(aw_in),
      .full     (),
      .pop      (aw_pop),
      .pop_data (aw_head),
      .empty    (aw_empty),
      .count    ()
  );

  kq_fifo #(
      .Width($bits(write_beat_t)),
      .Depth(WriteBufferDepth)
  ) u_w_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (w_fire),
      .push_data(w_in),
      .full     (w_full),
      .pop      (w_pop),
      .pop_data (w_head),
      .empty    (w_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Write engine
  // ===========================================================================

  kq_mem_gather #(
      .NumTargets(NumTargets),
      .BurstTagWidth(BurstTagWidth),
      .LenWidth(LenWidth),
      .SizeWidth(BeatSizeWidth),
      .BeatWidth(DataWidth)
  ) u_gather (
      .clk        (clk),
      .rst_n      (rst_n),
      .burst_valid(!aw_empty),
      .burst_pop  (aw_pop),
      .burst_tag  (aw_head.tag),
      .burst_addr (aw_head.addr),
      .burst_len  (aw_head.len),
      .burst_size (aw_head.size),
      .burst_fixed(aw_head.fixed),
      .burst_bad  (aw_head.bad),
      .beat_valid (!w_empty),
      .beat_pop   (w_pop),
      .beat_data  (w_head.data),
      .beat_strobe(w_head.strobe),
      .op_valid   (op_valid),
      .op_taken   (op_taken),
      .op_memory  (op_memory),
      .op_bad     (op_bad),
      .op_full    (op_full),
      .op_target  (op_target),
      .op_line    (op_line),
      .op_data    (op_data),
      .op_strobe  (op_strobe),
      .op_detail  (op_detail),
      .op_tag     (op_tag),
      .op_last    (op_last)
  );

  // ===========================================================================
  // Write responses
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_issued <= '0;
      track_logged <= '0;
      for (int t = 0; t < MaxBursts; t++) begin
        track_pending[t] <= '0;
      end
    end else begin
      for (int t = 0; t < MaxBursts; t++) begin
        track_pending[t] <= track_pending[t] +
            PendingWidth'(op_taken && op_tag == BurstTagWidth'(t)) -
            PendingWidth'(done_valid && done_tag == BurstTagWidth'(t));
      end
      if (aw_fire) begin
        track_logged[write_tag] <= 1'b0;
      end
      if (op_taken && op_last) begin
        track_issued[op_tag] <= 1'b1;
      end
      if (done_log) begin
        track_logged[done_tag] <= 1'b1;
      end
      if (b_load) begin
        track_issued[track_head] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      track_id[write_tag]   <= s_axi_awid;
      track_resp[write_tag] <= RespOkay;
    end
    if (done_valid && done_resp > track_resp[done_tag]) begin
      track_resp[done_tag] <= done_resp;
    end
  end

  assign done_logged = track_logged[done_tag];

  assign track_ready = track_issued[track_head] && (track_pending[track_head] == '0);
  assign b_load = track_ready && (!bvalid_q || s_axi_bready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_head <= '0;
      bvalid_q   <= 1'b0;
    end else if (b_load) begin
      track_head <= track_head + 1'b1;
      bvalid_q   <= 1'b1;
    end else if (s_axi_bready) begin
      bvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axi_bid   <= '0;
      s_axi_bresp <= RespOkay;
    end else if (b_load) begin
      s_axi_bid   <= track_id[track_head];
      s_axi_bresp <= track_resp[track_head];
    end
  end

  // Beats are counted from AWLEN, WLAST is checked by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_wlast;
  assign unused_wlast = s_axi_wlast;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
