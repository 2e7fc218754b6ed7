// =============================================================================
// kq_mem_port_formal.sv : response count and order proof of kq_mem_port
// =============================================================================

module kq_mem_port_formal
  import kq_pkg::*;
#(
    parameter bit CheckWrites = 1'b1,
    parameter bit CheckReads  = 1'b1,
    parameter bit CheckMarker = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic [  AxiIdWidth-1:0] awid,
    input logic [MemAddrWidth-1:0] awaddr,
    input logic [             7:0] awlen,
    input logic [             2:0] awsize,
    input logic [             1:0] awburst,
    input logic                    awvalid,
    input logic [MemDataWidth-1:0] wdata,
    input logic [             7:0] wstrb,
    input logic                    wlast,
    input logic                    wvalid,
    input logic                    bready,
    input logic [  AxiIdWidth-1:0] arid,
    input logic [MemAddrWidth-1:0] araddr,
    input logic [             7:0] arlen,
    input logic [             2:0] arsize,
    input logic [             1:0] arburst,
    input logic                    arvalid,
    input logic                    rready,

    input logic [NumChannels+NumInputs:0] target_error,
    input logic [NumChannels+NumInputs:0] target_reset,
    input logic                           mark
);

  localparam int NumTargets = NumChannels + 1 + NumInputs;
  localparam int EnvTarget = NumChannels;
  localparam int WeightTarget = NumChannels + 1;
  localparam int Rsp = MemRspLatency;
  localparam int MaxBursts = 4;
  localparam int CountWidth = $clog2(MaxBursts + 1);
  localparam int SlotWidth = $clog2(MaxBursts);
  localparam logic [7:0] MaxWriteLen = 8'd3;
  localparam logic [7:0] MaxReadLen = 8'd1;
  localparam logic [MemAddrWidth-1:0] PairMask = 20'h0003f;
  localparam logic [MemAddrWidth-1:0] Unmapped = 20'h3c000;
  localparam int WordsPerLine = LineWidth / MemDataWidth;

  logic                    awready;
  logic                    wready;
  logic [  AxiIdWidth-1:0] bid;
  logic [             1:0] bresp;
  logic                    bvalid;
  logic                    arready;
  logic [  AxiIdWidth-1:0] rid;
  logic [MemDataWidth-1:0] rdata;
  logic [             1:0] rresp;
  logic                    rlast;
  logic                    rvalid;

  kq_mem_if prog_bus[NumChannels] ();
  kq_mem_if env_bus ();
  kq_mem_if weight_bus[NumInputs] ();
  kq_err_if err_bus ();

  kq_mem_port u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (awid),
      .s_axi_awaddr (awaddr),
      .s_axi_awlen  (awlen),
      .s_axi_awsize (awsize),
      .s_axi_awburst(awburst),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_wlast  (wlast),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_bid    (bid),
      .s_axi_bresp  (bresp),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready),
      .s_axi_arid   (arid),
      .s_axi_araddr (araddr),
      .s_axi_arlen  (arlen),
      .s_axi_arsize (arsize),
      .s_axi_arburst(arburst),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_rid    (rid),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp),
      .s_axi_rlast  (rlast),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready),
      .prog         (prog_bus),
      .env          (env_bus),
      .weights      (weight_bus),
      .err          (err_bus)
  );

  // ===========================================================================
  // Memory targets
  // ===========================================================================

  // Only bit 0 of a W beat carries data here, and it lands on bit 0 of its
  // word in the line.
  function automatic logic carries_marker(logic [LineWidth-1:0] line);
    logic found;
    found = 1'b0;
    for (int w = 0; w < WordsPerLine; w++) begin
      found |= line[MemDataWidth*w];
    end
    return found;
  endfunction

  logic [NumTargets-1:0] request;
  logic [NumTargets-1:0] answer;
  logic [NumTargets-1:0] request_history[Rsp];
  logic [NumTargets-1:0] marked_write;

  for (genvar c = 0; c < NumChannels; c++) begin : g_prog
    assign request[c] = prog_bus[c].valid;
    assign marked_write[c] = prog_bus[c].valid && prog_bus[c].write && carries_marker(
        prog_bus[c].wdata
    );
    assign prog_bus[c].rsp_valid = answer[c];
    assign prog_bus[c].rsp_error = answer[c] && target_error[c];
    assign prog_bus[c].rsp_reset = answer[c] && target_error[c] && target_reset[c];
    assign prog_bus[c].rsp_rdata = '0;
  end

  assign request[EnvTarget] = env_bus.valid;
  assign marked_write[EnvTarget] = env_bus.valid && env_bus.write && carries_marker(env_bus.wdata);
  assign env_bus.rsp_valid = answer[EnvTarget];
  assign env_bus.rsp_error = answer[EnvTarget] && target_error[EnvTarget];
  assign env_bus.rsp_reset  = answer[EnvTarget] && target_error[EnvTarget] &&
      target_reset[EnvTarget];
  assign env_bus.rsp_rdata = '0;

  for (genvar i = 0; i < NumInputs; i++) begin : g_weights
    assign request[WeightTarget+i] = weight_bus[i].valid;
    assign marked_write[WeightTarget+i] = weight_bus[i].valid && weight_bus[i].write &&
        carries_marker(
        weight_bus[i].wdata
    );
    assign weight_bus[i].rsp_valid = answer[WeightTarget+i];
    assign weight_bus[i].rsp_error = answer[WeightTarget+i] && target_error[WeightTarget+i];
    assign weight_bus[i].rsp_reset = answer[WeightTarget+i] && target_error[WeightTarget+i] &&
        target_reset[WeightTarget+i];
    assign weight_bus[i].rsp_rdata = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int n = 0; n < Rsp; n++) begin
        request_history[n] <= '0;
      end
    end else begin
      request_history[0] <= request;
      for (int n = 1; n < Rsp; n++) begin
        request_history[n] <= request_history[n-1];
      end
    end
  end

  assign answer = request_history[Rsp-1];

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;
  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;

  // ===========================================================================
  // Shadow queues
  // ===========================================================================

  logic [AxiIdWidth-1:0] write_id    [MaxBursts];
  logic [           7:0] write_len   [MaxBursts];
  logic [ SlotWidth-1:0] write_head;
  logic [ SlotWidth-1:0] write_tail;
  logic [CountWidth-1:0] write_count;
  logic [ SlotWidth-1:0] data_head;
  logic [CountWidth-1:0] data_owed;
  logic [           7:0] data_beat;

  logic [AxiIdWidth-1:0] read_id     [MaxBursts];
  logic [           7:0] read_len    [MaxBursts];
  logic [ SlotWidth-1:0] read_head;
  logic [ SlotWidth-1:0] read_tail;
  logic [CountWidth-1:0] read_count;
  logic [           7:0] read_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_head  <= '0;
      write_tail  <= '0;
      write_count <= '0;
      data_head   <= '0;
      data_owed   <= '0;
      data_beat   <= '0;
      read_head   <= '0;
      read_tail   <= '0;
      read_count  <= '0;
      read_beat   <= '0;
    end else begin
      if (aw_fire) begin
        write_id[write_tail]  <= awid;
        write_len[write_tail] <= awlen;
        write_tail            <= write_tail + 1'b1;
      end
      if (b_fire) begin
        write_head <= write_head + 1'b1;
      end
      write_count <= write_count + CountWidth'(aw_fire) - CountWidth'(b_fire);

      if (w_fire) begin
        if (wlast) begin
          data_head <= data_head + 1'b1;
          data_beat <= '0;
        end else begin
          data_beat <= data_beat + 1'b1;
        end
      end
      data_owed <= data_owed + CountWidth'(aw_fire) - CountWidth'(w_fire && wlast);

      if (ar_fire) begin
        read_id[read_tail]  <= arid;
        read_len[read_tail] <= arlen;
        read_tail           <= read_tail + 1'b1;
      end
      if (r_fire) begin
        if (rlast) begin
          read_head <= read_head + 1'b1;
          read_beat <= '0;
        end else begin
          read_beat <= read_beat + 1'b1;
        end
      end
      read_count <= read_count + CountWidth'(ar_fire) - CountWidth'(r_fire && rlast);
    end
  end

  // ===========================================================================
  // Marked beat
  // ===========================================================================

  // One burst, chosen freely, may carry the marker in one beat. The marker
  // is answered once a write holding it has been on the memory bus for
  // MemRspLatency cycles.
  logic                 mark_used;
  logic                 marked_live;
  logic [SlotWidth-1:0] marked_slot;
  logic                 marker_sent;
  logic [      Rsp-1:0] marker_history;
  logic                 marker_answered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_used       <= 1'b0;
      marked_live     <= 1'b0;
      marked_slot     <= '0;
      marker_sent     <= 1'b0;
      marker_history  <= '0;
      marker_answered <= 1'b0;
    end else begin
      if (aw_fire && mark && !mark_used) begin
        mark_used   <= 1'b1;
        marked_live <= 1'b1;
        marked_slot <= write_tail;
      end
      if (b_fire && marked_live && write_head == marked_slot) begin
        marked_live <= 1'b0;
      end
      if (w_fire && wdata[0]) begin
        marker_sent <= 1'b1;
      end
      marker_history  <= {marker_history[Rsp-2:0], marked_write != '0};
      marker_answered <= marker_answered || marker_history[Rsp-1];
    end
  end

  // ===========================================================================
  // AXI master assumptions
  // ===========================================================================

  logic                    was_running;
  logic                    aw_waiting;
  logic                    w_waiting;
  logic                    ar_waiting;
  logic                    b_waiting;
  logic                    r_waiting;
  logic [  AxiIdWidth-1:0] awid_last;
  logic [MemAddrWidth-1:0] awaddr_last;
  logic [             7:0] awlen_last;
  logic [             2:0] awsize_last;
  logic [             1:0] awburst_last;
  logic [             7:0] wstrb_last;
  logic [MemDataWidth-1:0] wdata_last;
  logic                    wlast_last;
  logic [  AxiIdWidth-1:0] arid_last;
  logic [MemAddrWidth-1:0] araddr_last;
  logic [             7:0] arlen_last;
  logic [             2:0] arsize_last;
  logic [             1:0] arburst_last;
  logic [  AxiIdWidth-1:0] bid_last;
  logic [             1:0] bresp_last;
  logic [  AxiIdWidth-1:0] rid_last;
  logic [             1:0] rresp_last;
  logic                    rlast_last;

  always_ff @(posedge clk) begin
    was_running  <= rst_n;
    aw_waiting   <= awvalid && !awready;
    w_waiting    <= wvalid && !wready;
    ar_waiting   <= arvalid && !arready;
    b_waiting    <= bvalid && !bready;
    r_waiting    <= rvalid && !rready;
    awid_last    <= awid;
    awaddr_last  <= awaddr;
    awlen_last   <= awlen;
    awsize_last  <= awsize;
    awburst_last <= awburst;
    wstrb_last   <= wstrb;
    wdata_last   <= wdata;
    wlast_last   <= wlast;
    arid_last    <= arid;
    araddr_last  <= araddr;
    arlen_last   <= arlen;
    arsize_last  <= arsize;
    arburst_last <= arburst;
    bid_last     <= bid;
    bresp_last   <= bresp;
    rid_last     <= rid;
    rresp_last   <= rresp;
    rlast_last   <= rlast;
  end

  // Bursts start in two lines of each region or in an unmapped hole, which
  // keeps the solver within reach and still meets every target kind.
  function automatic logic in_reach(logic [MemAddrWidth-1:0] addr);
    logic [MemAddrWidth-1:0] pair;
    pair = addr & ~PairMask;
    return pair == MemProgBase || pair == MemProgBase + MemProgBankSpan ||
        pair == MemProgBase + MemProgChanSpan || pair == MemEnvBase || pair == MemDescBase ||
        pair == MemWeightBase || pair == Unmapped;
  endfunction

  // W beats follow their AW here, which AXI4 does not require.
  always_comb begin
    if (rst_n && was_running) begin
      if (aw_waiting) begin
        assume (awvalid && awid == awid_last && awaddr == awaddr_last && awlen == awlen_last &&
                awsize == awsize_last && awburst == awburst_last);
      end
      if (w_waiting) begin
        assume (wvalid && wstrb == wstrb_last && wlast == wlast_last && wdata == wdata_last);
      end
      if (ar_waiting) begin
        assume (arvalid && arid == arid_last && araddr == araddr_last && arlen == arlen_last &&
                arsize == arsize_last && arburst == arburst_last);
      end
    end
    assume (awlen <= MaxWriteLen);
    assume (arlen <= MaxReadLen);
    assume (awid < AxiIdWidth'(4));
    assume (arid < AxiIdWidth'(4));
    assume (in_reach(awaddr));
    assume (in_reach(araddr));
    if (wvalid) begin
      assume (data_owed != '0);
      assume (wlast == (data_beat == write_len[data_head]));
    end

    // The marker goes once, with its byte strobed, in a beat of the marked
    // burst, and no later beat of that burst writes the byte again. Reads
    // stay idle beside it.
    assume (wdata[MemDataWidth-1:1] == '0);
    if (!CheckMarker) begin
      assume (!wdata[0]);
    end else begin
      assume (!arvalid);
      if (wvalid && wdata[0]) begin
        assume (marked_live && data_head == marked_slot && !marker_sent && wstrb[0]);
      end
      if (wvalid && marker_sent && marked_live && data_head == marked_slot) begin
        assume (!wstrb[0]);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n && was_running) begin
      // responses held until taken
      if (CheckWrites && b_waiting) begin
        assert (bvalid && bid == bid_last && bresp == bresp_last);
      end
      if (CheckReads && r_waiting) begin
        assert (rvalid && rid == rid_last && rresp == rresp_last && rlast == rlast_last);
      end
    end

    if (rst_n) begin
      // one B per accepted AW, in order
      if (CheckWrites && bvalid) begin
        assert (write_count != '0 && bid == write_id[write_head]);
      end

      // an OKAY B only once every beat of its burst has reached the target
      if (CheckMarker && bvalid && marked_live && write_head == marked_slot && marker_sent &&
          bresp == 2'b00) begin
        assert (marker_answered);
      end

      // one R burst per accepted AR, in order, with its own length
      if (CheckReads && rvalid) begin
        assert (read_count != '0 && rid == read_id[read_head]);
        assert (rlast == (read_beat == read_len[read_head]));
      end

      if (CheckWrites) begin
        assert (write_count <= CountWidth'(MaxBursts));
      end
      if (CheckReads) begin
        assert (read_count <= CountWidth'(MaxBursts));
      end
    end
  end

  // ===========================================================================
  // Cover
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (!CheckMarker) begin
        cover (b_fire && write_count == CountWidth'(2) && bid != write_id[write_head+1'b1]);
        cover (r_fire && rlast && read_count == CountWidth'(2) && rresp == 2'b10);
        cover (u_dut.grant_write && u_dut.gather_full && write_count == CountWidth'(3));
      end else begin
        cover (bvalid && marked_live && write_head == marked_slot && marker_answered &&
               bresp == 2'b00 && write_len[write_head] != '0);
      end
    end
  end

  // reset in the first cycle only
  logic past_valid = 1'b0;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  always_comb begin
    assume (rst_n == past_valid);
  end

endmodule
