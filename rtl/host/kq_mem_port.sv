// =============================================================================
// kq_mem_port.sv : AXI4 slave to the host memory bus
// =============================================================================

module kq_mem_port
  import kq_pkg::*;
#(
    localparam int IdWidth    = 4,
    localparam int DataWidth  = 64,
    localparam int StrbWidth  = DataWidth / 8,
    localparam int LenWidth   = 8,
    localparam int SizeWidth  = 3,
    localparam int BurstWidth = 2,
    localparam int RespWidth  = 2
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
    input  logic [     IdWidth-1:0] s_axi_arid,
    input  logic [MemAddrWidth-1:0] s_axi_araddr,
    input  logic [    LenWidth-1:0] s_axi_arlen,
    input  logic [   SizeWidth-1:0] s_axi_arsize,
    input  logic [  BurstWidth-1:0] s_axi_arburst,
    input  logic                    s_axi_arvalid,
    output logic                    s_axi_arready,
    output logic [     IdWidth-1:0] s_axi_rid,
    output logic [   DataWidth-1:0] s_axi_rdata,
    output logic [   RespWidth-1:0] s_axi_rresp,
    output logic                    s_axi_rlast,
    output logic                    s_axi_rvalid,
    input  logic                    s_axi_rready,

    kq_mem_if.master prog   [NumChannels],
    kq_mem_if.master env,
    kq_mem_if.master weights[  NumInputs],
    kq_err_if.source err
);

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  localparam int MaxBursts = 4;
  localparam int BurstTagWidth = $clog2(MaxBursts);
  localparam int CountWidth = $clog2(MaxBursts + 1);
  localparam int BeatSizeWidth = 2;
  localparam logic [SizeWidth-1:0] MaxSize = SizeWidth'($clog2(StrbWidth));
  localparam int WriteBufferDepth = 4;
  localparam int ReadBufferDepth = 5;
  localparam int ReserveWidth = $clog2(ReadBufferDepth + 1);
  localparam int PendingWidth = 3;
  localparam int NumTargets = NumChannels + 1 + NumInputs;
  localparam int EnvTarget = NumChannels;
  localparam int WeightTarget = NumChannels + 1;
  localparam int LineBytes = LineWidth / 8;
  localparam int WordWidth = $clog2(LineWidth / DataWidth);
  localparam int WordLsb = $clog2(StrbWidth);
  localparam int DetailLsb = MemAddrWidth - ErrDetailWidth;
  localparam int Rsp = MemRspLatency;

  localparam logic [BurstWidth-1:0] BurstFixed = 2'b00;
  localparam logic [BurstWidth-1:0] BurstIncr = 2'b01;
  localparam logic [RespWidth-1:0] RespOkay = 2'b00;
  localparam logic [RespWidth-1:0] RespSlvErr = 2'b10;
  localparam logic [RespWidth-1:0] RespDecErr = 2'b11;

  typedef struct packed {
    logic [BurstTagWidth-1:0] tag;
    logic [MemAddrWidth-1:0]  addr;
    logic [LenWidth-1:0]      len;
    logic [BeatSizeWidth-1:0] size;
    logic                     fixed;
    logic                     bad;
  } write_burst_t;

  typedef struct packed {
    logic [IdWidth-1:0]       id;
    logic [MemAddrWidth-1:0]  addr;
    logic [LenWidth-1:0]      len;
    logic [BeatSizeWidth-1:0] size;
    logic                     fixed;
    logic                     bad;
  } read_burst_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [StrbWidth-1:0] strobe;
  } write_beat_t;

  typedef struct packed {
    logic [IdWidth-1:0]   id;
    logic [DataWidth-1:0] data;
    logic [RespWidth-1:0] resp;
    logic                 last;
  } read_beat_t;

  // A line operation, or a beat that never reaches a target (unmapped or bad)
  typedef struct packed {
    logic                        from_write;
    logic                        memory;
    logic                        bad;
    logic [NumTargets-1:0]       target;
    logic                        write;
    logic                        rmw;
    logic [MemLineAddrWidth-1:0] line;
    logic [LineWidth-1:0]        data;
    logic [LineBytes-1:0]        strobe;
    logic [ErrDetailWidth-1:0]   detail;
    logic [BurstTagWidth-1:0]    tag;
    logic                        last;
    logic                        first;
    logic [IdWidth-1:0]          id;
    logic [WordWidth-1:0]        word;
  } mem_op_t;

  // ===========================================================================
  // Signals
  // ===========================================================================

  logic                                awready_q;
  logic                                arready_q;
  logic                                bvalid_q;
  logic                                rvalid_q;
  logic                                aw_fire;
  logic                                w_fire;
  logic                                b_fire;
  logic                                ar_fire;
  logic                                r_fire;
  logic                                r_last_fire;
  logic         [      CountWidth-1:0] write_outstanding;
  logic         [      CountWidth-1:0] write_outstanding_next;
  logic         [      CountWidth-1:0] read_outstanding;
  logic         [      CountWidth-1:0] read_outstanding_next;
  logic         [   BurstTagWidth-1:0] write_tag;

  logic                                aw_bad;
  logic                                ar_bad;
  write_burst_t                        aw_in;
  write_burst_t                        aw_head;
  logic                                aw_empty;
  logic                                aw_pop;
  write_beat_t                         w_in;
  write_beat_t                         w_head;
  logic                                w_full;
  logic                                w_empty;
  logic                                w_pop;
  read_burst_t                         ar_in;
  read_burst_t                         ar_head;
  logic                                ar_empty;
  logic                                ar_pop;

  logic                                gather_valid;
  logic                                gather_taken;
  logic                                gather_memory;
  logic                                gather_bad;
  logic                                gather_full;
  logic         [      NumTargets-1:0] gather_target;
  logic         [MemLineAddrWidth-1:0] gather_line;
  logic         [       LineWidth-1:0] gather_data;
  logic         [       LineBytes-1:0] gather_strobe;
  logic         [  ErrDetailWidth-1:0] gather_detail;
  logic         [   BurstTagWidth-1:0] gather_tag;
  logic                                gather_last;
  mem_op_t                             write_op;

  logic                                read_active;
  logic         [         IdWidth-1:0] read_id;
  logic         [    MemAddrWidth-1:0] read_addr;
  logic         [        LenWidth-1:0] read_beats_left;
  logic         [   BeatSizeWidth-1:0] read_size;
  logic                                read_fixed;
  logic                                read_bad;
  logic                                read_first;
  logic         [    ReserveWidth-1:0] read_reserved;
  logic                                read_mapped;
  logic         [      NumTargets-1:0] read_target;
  logic         [MemLineAddrWidth-1:0] read_line;
  logic         [    MemAddrWidth-1:0] read_next_addr;
  logic                                read_last_beat;
  mem_op_t                             read_op;

  logic                                hazard;
  logic                                writeback;
  logic                                write_request;
  logic                                read_request;
  logic                                grant_write;
  logic                                grant_read;
  logic                                prefer_write;
  mem_op_t                             writeback_op;
  logic         [               Rsp:0] stage_valid;
  mem_op_t                             stage_op               [     Rsp+1];
  mem_op_t                             done_op;

  logic         [      NumTargets-1:0] request_valid;
  logic         [      NumTargets-1:0] response_valid;
  logic         [      NumTargets-1:0] response_error;
  logic         [      NumTargets-1:0] response_reset;
  logic         [       LineWidth-1:0] response_data          [NumTargets];
  logic                                done_error;
  logic                                done_reset;
  logic         [       LineWidth-1:0] done_line;
  logic         [       DataWidth-1:0] done_word;
  logic         [       RespWidth-1:0] done_resp;
  logic                                write_done;
  logic                                read_done;

  logic         [         IdWidth-1:0] track_id               [ MaxBursts];
  logic         [       RespWidth-1:0] track_resp             [ MaxBursts];
  logic         [    PendingWidth-1:0] track_pending          [ MaxBursts];
  logic         [       MaxBursts-1:0] track_issued;
  logic         [       MaxBursts-1:0] track_logged;
  logic         [   BurstTagWidth-1:0] track_head;
  logic                                track_ready;
  logic                                b_load;

  read_beat_t                          r_in;
  read_beat_t                          r_head;
  logic                                r_empty;
  logic                                r_load;

  logic                                event_burst;
  logic                                event_locked;
  err_code_e                           event_code;

  // ===========================================================================
  // Address and data channels
  // ===========================================================================

  assign aw_fire = s_axi_awvalid && s_axi_awready;
  assign w_fire = s_axi_wvalid && s_axi_wready;
  assign b_fire = s_axi_bvalid && s_axi_bready;
  assign ar_fire = s_axi_arvalid && s_axi_arready;
  assign r_fire = s_axi_rvalid && s_axi_rready;
  assign r_last_fire = r_fire && s_axi_rlast;

  assign write_outstanding_next = write_outstanding + CountWidth'(aw_fire) - CountWidth'(b_fire);
  assign read_outstanding_next = read_outstanding + CountWidth'(ar_fire) - CountWidth'(r_last_fire);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_outstanding <= '0;
      read_outstanding  <= '0;
      write_tag         <= '0;
      awready_q         <= 1'b0;
      arready_q         <= 1'b0;
    end else begin
      write_outstanding <= write_outstanding_next;
      read_outstanding  <= read_outstanding_next;
      write_tag         <= write_tag + BurstTagWidth'(aw_fire);
      awready_q         <= (write_outstanding_next < CountWidth'(MaxBursts));
      arready_q         <= (read_outstanding_next < CountWidth'(MaxBursts));
    end
  end

  // Readies and valids are masked while rst_n is low, because the flops keep
  // their old value until the first reset edge.
  assign s_axi_awready = awready_q && rst_n;
  assign s_axi_wready = !w_full && rst_n;
  assign s_axi_arready = arready_q && rst_n;
  assign s_axi_bvalid = bvalid_q && rst_n;
  assign s_axi_rvalid = rvalid_q && rst_n;

  // WRAP, the reserved burst type and beats wider than the bus are answered
  // with SLVERR and never reach a target.
  assign aw_bad = (s_axi_awburst != BurstFixed && s_axi_awburst != BurstIncr) ||
      (s_axi_awsize > MaxSize);
  assign ar_bad = (s_axi_arburst != BurstFixed && s_axi_arburst != BurstIncr) ||
      (s_axi_arsize > MaxSize);

  assign aw_in = '{
          tag: write_tag,
          addr: s_axi_awaddr,
          len: s_axi_awlen,
          size: s_axi_awsize[BeatSizeWidth-1:0],
          fixed: (s_axi_awburst == BurstFixed),
          bad: aw_bad
      };

  assign ar_in = '{
          id: s_axi_arid,
          addr: s_axi_araddr,
          len: s_axi_arlen,
          size: s_axi_arsize[BeatSizeWidth-1:0],
          fixed: (s_axi_arburst == BurstFixed),
          bad: ar_bad
      };

  assign w_in = '{data: s_axi_wdata, strobe: s_axi_wstrb};

  // The burst counters bound the address queues, so they never fill.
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

  kq_fifo #(
      .Width($bits(read_burst_t)),
      .Depth(MaxBursts)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ar_fire),
      .push_data(ar_in),
      .full     (),
      .pop      (ar_pop),
      .pop_data (ar_head),
      .empty    (ar_empty),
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
      .op_valid   (gather_valid),
      .op_taken   (gather_taken),
      .op_memory  (gather_memory),
      .op_bad     (gather_bad),
      .op_full    (gather_full),
      .op_target  (gather_target),
      .op_line    (gather_line),
      .op_data    (gather_data),
      .op_strobe  (gather_strobe),
      .op_detail  (gather_detail),
      .op_tag     (gather_tag),
      .op_last    (gather_last)
  );

  // A partial line starts as the read half of a read-modify-write.
  assign write_op = '{
          from_write: 1'b1,
          memory: gather_memory,
          bad: gather_bad,
          target: gather_target,
          write: gather_full,
          rmw: gather_memory && !gather_full,
          line: gather_line,
          data: gather_data,
          strobe: gather_strobe,
          detail: gather_detail,
          tag: gather_tag,
          last: gather_last,
          first: 1'b0,
          id: '0,
          word: '0
      };

  // ===========================================================================
  // Read engine
  // ===========================================================================

  // Reads take one line operation per beat, so the line end is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  kq_mem_beat #(
      .NumTargets(NumTargets),
      .SizeWidth (BeatSizeWidth)
  ) u_read_beat (
      .addr     (read_addr),
      .size     (read_size),
      .fixed    (read_fixed),
      .mapped   (read_mapped),
      .target   (read_target),
      .line     (read_line),
      .next_addr(read_next_addr),
      .line_end ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign read_last_beat = (read_beats_left == '0);
  assign ar_pop = !ar_empty && (!read_active || (grant_read && read_last_beat));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_active <= 1'b0;
    end else if (ar_pop) begin
      read_active <= 1'b1;
    end else if (grant_read && read_last_beat) begin
      read_active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_pop) begin
      read_id         <= ar_head.id;
      read_addr       <= ar_head.addr;
      read_beats_left <= ar_head.len;
      read_size       <= ar_head.size;
      read_fixed      <= ar_head.fixed;
      read_bad        <= ar_head.bad;
      read_first      <= 1'b1;
    end else if (grant_read) begin
      read_addr       <= read_next_addr;
      read_beats_left <= read_beats_left - 1'b1;
      read_first      <= 1'b0;
    end
  end

  // Each beat reserves its place in the read buffer when it is issued, so a
  // stalled R channel can never overflow the buffer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_reserved <= '0;
    end else begin
      read_reserved <= read_reserved + ReserveWidth'(grant_read) - ReserveWidth'(r_load);
    end
  end

  assign read_op = '{
          from_write: 1'b0,
          memory: read_mapped && !read_bad,
          bad: read_bad,
          target: read_bad ? '0 : read_target,
          write: 1'b0,
          rmw: 1'b0,
          line: read_line,
          data: '0,
          strobe: '0,
          detail: read_addr[MemAddrWidth-1:DetailLsb],
          tag: '0,
          last: read_last_beat,
          first: read_first,
          id: read_id,
          word: read_addr[WordLsb+:WordWidth]
      };

  // ===========================================================================
  // Memory bus arbitration
  // ===========================================================================

  // While a read-modify-write is in flight, its line takes no further write
  // and its target no further read half until the write half is on the bus.
  // The first avoids writing back over newer data, the second keeps one
  // read-modify-write open per target, which is all the envelope and weight
  // memories track.
  always_comb begin
    hazard = 1'b0;
    for (int s = 0; s < Rsp; s++) begin
      if (stage_valid[s] && stage_op[s].from_write && stage_op[s].rmw && !stage_op[s].write &&
          stage_op[s].target == write_op.target && write_op.memory &&
          (stage_op[s].line == write_op.line || write_op.rmw)) begin
        hazard = 1'b1;
      end
    end
  end

  // The write half of a read-modify-write goes out in the cycle after the
  // read answers and takes priority over both engines.
  assign writeback = stage_valid[Rsp] && done_op.from_write && done_op.memory && done_op.rmw &&
      !done_op.write && !done_error;
  assign write_request = gather_valid && !hazard && !writeback;
  assign read_request = read_active && (read_reserved < ReserveWidth'(ReadBufferDepth)) &&
      !writeback;
  assign grant_write = write_request && (!read_request || prefer_write);
  assign grant_read = read_request && (!write_request || !prefer_write);
  assign gather_taken = grant_write;

  always_comb begin
    writeback_op       = done_op;
    writeback_op.write = 1'b1;
    for (int b = 0; b < LineBytes; b++) begin
      if (!done_op.strobe[b]) begin
        writeback_op.data[8*b+:8] = done_line[8*b+:8];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_write <= 1'b0;
    end else if (grant_write) begin
      prefer_write <= 1'b0;
    end else if (grant_read) begin
      prefer_write <= 1'b1;
    end
  end

  // ===========================================================================
  // Operation pipeline
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[Rsp-1:0], writeback || grant_write || grant_read};
    end
  end

  always_ff @(posedge clk) begin
    if (writeback) begin
      stage_op[0] <= writeback_op;
    end else if (grant_write) begin
      stage_op[0] <= write_op;
    end else begin
      stage_op[0] <= read_op;
    end
    for (int s = 1; s <= Rsp; s++) begin
      stage_op[s] <= stage_op[s-1];
    end
  end

  assign done_op = stage_op[Rsp];

  // ===========================================================================
  // Targets
  // ===========================================================================

  for (genvar c = 0; c < NumChannels; c++) begin : g_prog
    assign prog[c].valid     = request_valid[c];
    assign prog[c].write     = stage_op[0].write;
    assign prog[c].rmw       = stage_op[0].rmw;
    assign prog[c].line      = stage_op[0].line;
    assign prog[c].wdata     = stage_op[0].data;
    assign response_valid[c] = prog[c].rsp_valid;
    assign response_error[c] = prog[c].rsp_error;
    assign response_reset[c] = prog[c].rsp_reset;
    assign response_data[c]  = prog[c].rsp_rdata;
  end

  assign env.valid                 = request_valid[EnvTarget];
  assign env.write                 = stage_op[0].write;
  assign env.rmw                   = stage_op[0].rmw;
  assign env.line                  = stage_op[0].line;
  assign env.wdata                 = stage_op[0].data;
  assign response_valid[EnvTarget] = env.rsp_valid;
  assign response_error[EnvTarget] = env.rsp_error;
  assign response_reset[EnvTarget] = env.rsp_reset;
  assign response_data[EnvTarget]  = env.rsp_rdata;

  for (genvar i = 0; i < NumInputs; i++) begin : g_weights
    assign weights[i].valid               = request_valid[WeightTarget+i];
    assign weights[i].write               = stage_op[0].write;
    assign weights[i].rmw                 = stage_op[0].rmw;
    assign weights[i].line                = stage_op[0].line;
    assign weights[i].wdata               = stage_op[0].data;
    assign response_valid[WeightTarget+i] = weights[i].rsp_valid;
    assign response_error[WeightTarget+i] = weights[i].rsp_error;
    assign response_reset[WeightTarget+i] = weights[i].rsp_reset;
    assign response_data[WeightTarget+i]  = weights[i].rsp_rdata;
  end

  assign request_valid = (rst_n && stage_valid[0] && stage_op[0].memory) ? stage_op[0].target : '0;

  always_comb begin
    done_error = 1'b0;
    done_reset = 1'b0;
    done_line  = '0;
    for (int k = 0; k < NumTargets; k++) begin
      if (done_op.target[k]) begin
        done_error = done_error | response_error[k] | !response_valid[k];
        done_reset = done_reset | (response_valid[k] & response_error[k] & response_reset[k]);
        done_line  = done_line | response_data[k];
      end
    end
  end

  // ===========================================================================
  // Completion
  // ===========================================================================

  assign done_word = done_line[DataWidth*done_op.word+:DataWidth];

  always_comb begin
    if (done_op.memory) begin
      done_resp = done_error ? RespSlvErr : RespOkay;
    end else begin
      done_resp = done_op.bad ? RespSlvErr : RespDecErr;
    end
  end

  // An accepted read half is not done yet, its write half completes it.
  assign write_done = stage_valid[Rsp] && done_op.from_write && !writeback;
  assign read_done  = stage_valid[Rsp] && !done_op.from_write;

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
            PendingWidth'(grant_write && gather_tag == BurstTagWidth'(t)) -
            PendingWidth'(write_done && done_op.tag == BurstTagWidth'(t));
      end
      if (aw_fire) begin
        track_logged[write_tag] <= 1'b0;
      end
      if (grant_write && gather_last) begin
        track_issued[gather_tag] <= 1'b1;
      end
      if (event_locked && done_op.from_write) begin
        track_logged[done_op.tag] <= 1'b1;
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
    if (write_done && done_resp > track_resp[done_op.tag]) begin
      track_resp[done_op.tag] <= done_resp;
    end
  end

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

  // ===========================================================================
  // Read responses
  // ===========================================================================

  assign r_in = '{
          id: done_op.id,
          data: (done_resp == RespOkay) ? done_word : '0,
          resp: done_resp,
          last: done_op.last
      };

  /* verilator lint_off PINCONNECTEMPTY */
  kq_fifo #(
      .Width($bits(read_beat_t)),
      .Depth(ReadBufferDepth)
  ) u_r_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (read_done),
      .push_data(r_in),
      .full     (),
      .pop      (r_load),
      .pop_data (r_head),
      .empty    (r_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign r_load = !r_empty && (!rvalid_q || s_axi_rready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rvalid_q <= 1'b0;
    end else if (r_load) begin
      rvalid_q <= 1'b1;
    end else if (s_axi_rready) begin
      rvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axi_rid   <= '0;
      s_axi_rdata <= '0;
      s_axi_rresp <= RespOkay;
      s_axi_rlast <= 1'b0;
    end else if (r_load) begin
      s_axi_rid   <= r_head.id;
      s_axi_rdata <= r_head.data;
      s_axi_rresp <= r_head.resp;
      s_axi_rlast <= r_head.last;
    end
  end

  // ===========================================================================
  // Error events
  // ===========================================================================

  // One operation completes per cycle, so at most one event is raised per
  // cycle. A bad burst logs once. A write burst logs its first refused line
  // only, because the beats of a line are refused together, while every
  // refused read beat logs on its own.
  assign event_burst = stage_valid[Rsp] && done_op.bad && (done_op.from_write || done_op.first);
  assign event_locked = stage_valid[Rsp] && done_op.memory && done_error &&
      (!done_op.from_write || !track_logged[done_op.tag]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.valid <= 1'b0;
    end else begin
      err.valid <= event_burst || event_locked;
    end
  end

  always_comb begin
    if (event_burst) begin
      event_code = ERR_MEM_BURST;
    end else if (done_reset) begin
      event_code = ERR_SOFT_RESET;
    end else begin
      event_code = ERR_MEM_LOCKED;
    end
  end

  always_ff @(posedge clk) begin
    if (event_burst || event_locked) begin
      err.code   <= event_code;
      err.detail <= done_op.detail;
    end
  end

  // Beats are counted from AWLEN, WLAST is checked by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_wlast;
  assign unused_wlast = s_axi_wlast;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
