// =============================================================================
// kq_mem_port_chk.sv : bound assertions for kq_mem_port
// =============================================================================

module kq_mem_port_chk
  import kq_pkg::*;
#(
    parameter int IdWidth    = 4,
    parameter int DataWidth  = 64,
    parameter int LenWidth   = 8,
    parameter int NumTargets = NumChannels + 1 + NumInputs,
    parameter int MaxBursts  = 4,

    localparam int StrbWidth  = DataWidth / 8,
    localparam int CountWidth = $clog2(MaxBursts + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [     IdWidth-1:0] s_axi_awid,
    input logic [MemAddrWidth-1:0] s_axi_awaddr,
    input logic [    LenWidth-1:0] s_axi_awlen,
    input logic [             2:0] s_axi_awsize,
    input logic [             1:0] s_axi_awburst,
    input logic                    s_axi_awvalid,
    input logic                    s_axi_awready,
    input logic [   DataWidth-1:0] s_axi_wdata,
    input logic [   StrbWidth-1:0] s_axi_wstrb,
    input logic                    s_axi_wlast,
    input logic                    s_axi_wvalid,
    input logic                    s_axi_wready,
    input logic [     IdWidth-1:0] s_axi_bid,
    input logic [             1:0] s_axi_bresp,
    input logic                    s_axi_bvalid,
    input logic                    s_axi_bready,
    input logic [     IdWidth-1:0] s_axi_arid,
    input logic [MemAddrWidth-1:0] s_axi_araddr,
    input logic [    LenWidth-1:0] s_axi_arlen,
    input logic [             2:0] s_axi_arsize,
    input logic [             1:0] s_axi_arburst,
    input logic                    s_axi_arvalid,
    input logic                    s_axi_arready,
    input logic [     IdWidth-1:0] s_axi_rid,
    input logic [   DataWidth-1:0] s_axi_rdata,
    input logic [             1:0] s_axi_rresp,
    input logic                    s_axi_rlast,
    input logic                    s_axi_rvalid,
    input logic                    s_axi_rready,

    input logic      [      NumTargets-1:0] request_valid,
    input logic                             request_write,
    input logic                             request_rmw,
    input logic      [MemLineAddrWidth-1:0] request_line,
    input logic      [      NumTargets-1:0] response_valid,
    input logic      [      NumTargets-1:0] response_error,
    input logic      [      NumTargets-1:0] response_reset,
    input logic                             err_valid,
    input err_code_e                        err_code,
    input logic      [      CountWidth-1:0] write_outstanding,
    input logic      [      CountWidth-1:0] read_outstanding
);

  // Deep enough for every burst the port can hold plus the W beats buffered
  // ahead of their AW.
  localparam int ModelDepth = 16;
  localparam int PointerWidth = $clog2(ModelDepth);
  localparam logic [PointerWidth:0] ModelLimit = (PointerWidth + 1)'(ModelDepth);
  localparam int Rsp = MemRspLatency;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = s_axi_awvalid && s_axi_awready;
  assign w_fire  = s_axi_wvalid && s_axi_wready;
  assign b_fire  = s_axi_bvalid && s_axi_bready;
  assign ar_fire = s_axi_arvalid && s_axi_arready;
  assign r_fire  = s_axi_rvalid && s_axi_rready;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Reset
  // ===========================================================================

  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |->
      !s_axi_awready && !s_axi_wready && !s_axi_arready && !s_axi_bvalid && !s_axi_rvalid &&
      request_valid == '0)
  else $error("kq_mem_port_chk: ready, valid or memory request during reset");

  // ===========================================================================
  // Channel handshakes
  // ===========================================================================

  // The port gate of kq_top drops the valids in the first cycle in which rst_n
  // is low, and the reset reaches this unit L_RESET cycles later. A drop is
  // therefore judged that many cycles on, and the unit's own reset by then
  // excuses it.
  localparam int ResetDelay = LReset;

  a_aw_hold :
  assert property (s_axi_awvalid && !s_axi_awready ##1 !(s_axi_awvalid && $stable(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst}
  )) |-> ##ResetDelay !rst_n)
  else $error("kq_mem_port_chk: AW dropped or changed before AWREADY");

  a_w_hold :
  assert property (s_axi_wvalid && !s_axi_wready ##1 !(s_axi_wvalid && $stable(
      {s_axi_wdata, s_axi_wstrb, s_axi_wlast}
  )) |-> ##ResetDelay !rst_n)
  else $error("kq_mem_port_chk: W dropped or changed before WREADY");

  a_ar_hold :
  assert property (s_axi_arvalid && !s_axi_arready ##1 !(s_axi_arvalid && $stable(
      {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst}
  )) |-> ##ResetDelay !rst_n)
  else $error("kq_mem_port_chk: AR dropped or changed before ARREADY");

  a_b_hold :
  assert property (s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ))
  else $error("kq_mem_port_chk: B dropped or changed before BREADY");

  a_r_hold :
  assert property (s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ))
  else $error("kq_mem_port_chk: R dropped or changed before RREADY");

  a_outstanding :
  assert property (int'(write_outstanding) <= MaxBursts && int'(read_outstanding) <= MaxBursts)
  else $error("kq_mem_port_chk: more than %0d bursts outstanding", MaxBursts);

  // ===========================================================================
  // Burst accounting
  // ===========================================================================

  logic [  LenWidth-1:0] aw_len     [ModelDepth];
  logic [PointerWidth:0] aw_put;
  logic [PointerWidth:0] aw_get;
  logic [  LenWidth-1:0] w_len      [ModelDepth];
  logic [PointerWidth:0] w_put;
  logic [PointerWidth:0] w_get;
  logic [  LenWidth-1:0] w_beats;
  logic [   IdWidth-1:0] b_id       [ModelDepth];
  logic [PointerWidth:0] b_put;
  logic [PointerWidth:0] b_get;
  logic [   IdWidth-1:0] ar_id      [ModelDepth];
  logic [  LenWidth-1:0] ar_len     [ModelDepth];
  logic [PointerWidth:0] ar_put;
  logic [PointerWidth:0] ar_get;
  logic [  LenWidth-1:0] r_beats;
  logic                  pair_ready;

  logic [PointerWidth:0] aw_held;
  logic [PointerWidth:0] w_held;
  logic [PointerWidth:0] b_held;
  logic [PointerWidth:0] ar_held;

  assign pair_ready = (aw_put != aw_get) && (w_put != w_get);
  assign aw_held    = aw_put - aw_get;
  assign w_held     = w_put - w_get;
  assign b_held     = b_put - b_get;
  assign ar_held    = ar_put - ar_get;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_put  <= '0;
      aw_get  <= '0;
      w_put   <= '0;
      w_get   <= '0;
      w_beats <= '0;
      b_put   <= '0;
      b_get   <= '0;
      ar_put  <= '0;
      ar_get  <= '0;
      r_beats <= '0;
    end else begin

      // AW lengths against W bursts, in order
      if (aw_fire) begin
        aw_len[aw_put[PointerWidth-1:0]] <= s_axi_awlen;
        b_id[b_put[PointerWidth-1:0]]    <= s_axi_awid;
        aw_put                           <= aw_put + 1'b1;
        b_put                            <= b_put + 1'b1;
      end
      if (w_fire) begin
        if (s_axi_wlast) begin
          w_len[w_put[PointerWidth-1:0]] <= w_beats;
          w_put                          <= w_put + 1'b1;
          w_beats                        <= '0;
        end else begin
          w_beats <= w_beats + 1'b1;
        end
      end
      if (pair_ready) begin
        a_wlast_position :
        assert (w_len[w_get[PointerWidth-1:0]] == aw_len[aw_get[PointerWidth-1:0]])
        else
          $error(
              "kq_mem_port_chk: WLAST after %0d beats, AWLEN+1 is %0d",
              w_len[w_get[PointerWidth-1:0]] + 1,
              aw_len[aw_get[PointerWidth-1:0]] + 1
          );
        aw_get <= aw_get + 1'b1;
        w_get  <= w_get + 1'b1;
      end

      // One B per AW, in AW order
      if (b_fire) begin
        a_b_expected :
        assert (b_put != b_get && s_axi_bid == b_id[b_get[PointerWidth-1:0]])
        else $error("kq_mem_port_chk: B with ID %0d not expected", s_axi_bid);
        b_get <= b_get + 1'b1;
      end

      // ARLEN+1 R beats per AR, in AR order
      if (ar_fire) begin
        ar_id[ar_put[PointerWidth-1:0]]  <= s_axi_arid;
        ar_len[ar_put[PointerWidth-1:0]] <= s_axi_arlen;
        ar_put                           <= ar_put + 1'b1;
      end
      if (r_fire) begin
        a_r_expected :
        assert (ar_put != ar_get && s_axi_rid == ar_id[ar_get[PointerWidth-1:0]] &&
                s_axi_rlast == (r_beats == ar_len[ar_get[PointerWidth-1:0]]))
        else
          $error(
              "kq_mem_port_chk: R beat %0d with ID %0d and RLAST %0b not expected",
              r_beats,
              s_axi_rid,
              s_axi_rlast
          );
        if (s_axi_rlast) begin
          ar_get  <= ar_get + 1'b1;
          r_beats <= '0;
        end else begin
          r_beats <= r_beats + 1'b1;
        end
      end

      a_model_depth :
      assert (aw_held < ModelLimit && w_held < ModelLimit && b_held < ModelLimit &&
              ar_held < ModelLimit)
      else $error("kq_mem_port_chk: burst model overflow");
    end
  end

  // ===========================================================================
  // Memory bus
  // ===========================================================================

  // Past requests are kept in flops here rather than taken with $past, which
  // gave wrong values in this Verilator release when several delays of one
  // signal were used.
  logic [      NumTargets-1:0] valid_history      [     Rsp+1];
  logic [               Rsp:0] write_history;
  logic [               Rsp:0] rmw_history;
  logic [MemLineAddrWidth-1:0] line_history       [     Rsp+1];
  logic [                15:0] writes_answered;
  logic [                15:0] answered_at_wlast  [ModelDepth];
  logic [      PointerWidth:0] wlast_count;
  logic [      PointerWidth:0] b_count;
  logic [      NumTargets-1:0] error_last;
  logic                        reset_refusal_last;
  logic                        lock_refusal_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int n = 0; n <= Rsp; n++) begin
        valid_history[n] <= '0;
      end
    end else begin
      valid_history[0] <= request_valid;
      for (int n = 1; n <= Rsp; n++) begin
        valid_history[n] <= valid_history[n-1];
      end
    end
    write_history   <= {write_history[Rsp-1:0], request_write};
    rmw_history     <= {rmw_history[Rsp-1:0], request_rmw};
    line_history[0] <= request_line;
    for (int n = 1; n <= Rsp; n++) begin
      line_history[n] <= line_history[n-1];
    end
    error_last <= response_error;

    // An OKAY B needs a line write answered after the WLAST of its burst.
    if (!rst_n) begin
      writes_answered <= '0;
      wlast_count     <= '0;
      b_count         <= '0;
    end else begin
      writes_answered <= writes_answered + 16'(valid_history[Rsp-1] != '0 && write_history[Rsp-1]);
      if (w_fire && s_axi_wlast) begin
        answered_at_wlast[wlast_count[PointerWidth-1:0]] <= writes_answered;
        wlast_count <= wlast_count + 1'b1;
      end
      if (b_fire) begin
        a_b_after_target :
        assert (wlast_count != b_count && (s_axi_bresp != 2'b00 ||
                writes_answered != answered_at_wlast[b_count[PointerWidth-1:0]]))
        else
          $error("kq_mem_port_chk: B with ID %0d before its burst reached the target", s_axi_bid);
        b_count <= b_count + 1'b1;
      end
    end
    reset_refusal_last <= |(response_valid & response_error & response_reset);
    lock_refusal_last  <= |(response_valid & response_error & ~response_reset);
  end

  a_one_request :
  assert property ($onehot0(request_valid))
  else $error("kq_mem_port_chk: two memory requests in one cycle");

  for (genvar k = 0; k < NumTargets; k++) begin : g_target
    logic rmw_write;
    logic read_half_done;

    assign rmw_write = request_valid[k] && request_write && request_rmw;
    assign read_half_done = valid_history[Rsp][k] && !write_history[Rsp] && rmw_history[Rsp] &&
        !error_last[k];

    a_response_time :
    assert property (response_valid[k] == valid_history[Rsp-1][k])
    else $error("kq_mem_port_chk: target %0d answer out of time", k);

    a_reset_refusal :
    assert property (response_reset[k] |-> response_valid[k] && response_error[k])
    else $error("kq_mem_port_chk: target %0d flags a soft reset without a refusal", k);

    // The write half must follow an accepted read half in the cycle after its
    // answer, on the same line.
    a_rmw_write_follows :
    assert property (read_half_done |-> rmw_write && request_line == line_history[Rsp])
    else $error("kq_mem_port_chk: target %0d accepted read half without its write", k);

    a_rmw_write_paired :
    assert property (rmw_write |-> read_half_done && request_line == line_history[Rsp])
    else $error("kq_mem_port_chk: target %0d write half without its read", k);
  end

  // ===========================================================================
  // Error events
  // ===========================================================================

  // A target answers only in the cycle its operation completes, so an event
  // in the next cycle belongs to that answer.
  a_event_code :
  assert property (err_valid |-> err_code inside {ERR_MEM_LOCKED, ERR_MEM_BURST, ERR_SOFT_RESET})
  else $error("kq_mem_port_chk: event with code %0h", err_code);

  a_event_reset :
  assert property (err_valid && reset_refusal_last |-> err_code == ERR_SOFT_RESET)
  else $error("kq_mem_port_chk: refusal in soft reset logged with code %0h", err_code);

  a_event_locked :
  assert property (err_valid && lock_refusal_last |-> err_code == ERR_MEM_LOCKED)
  else $error("kq_mem_port_chk: locked refusal logged with code %0h", err_code);

endmodule

bind kq_mem_port kq_mem_port_chk #(
    .IdWidth   (IdWidth),
    .DataWidth (DataWidth),
    .LenWidth  (LenWidth),
    .NumTargets(NumTargets),
    .MaxBursts (MaxBursts)
) u_kq_mem_port_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axi_awid       (s_axi_awid),
    .s_axi_awaddr     (s_axi_awaddr),
    .s_axi_awlen      (s_axi_awlen),
    .s_axi_awsize     (s_axi_awsize),
    .s_axi_awburst    (s_axi_awburst),
    .s_axi_awvalid    (s_axi_awvalid),
    .s_axi_awready    (s_axi_awready),
    .s_axi_wdata      (s_axi_wdata),
    .s_axi_wstrb      (s_axi_wstrb),
    .s_axi_wlast      (s_axi_wlast),
    .s_axi_wvalid     (s_axi_wvalid),
    .s_axi_wready     (s_axi_wready),
    .s_axi_bid        (s_axi_bid),
    .s_axi_bresp      (s_axi_bresp),
    .s_axi_bvalid     (s_axi_bvalid),
    .s_axi_bready     (s_axi_bready),
    .s_axi_arid       (s_axi_arid),
    .s_axi_araddr     (s_axi_araddr),
    .s_axi_arlen      (s_axi_arlen),
    .s_axi_arsize     (s_axi_arsize),
    .s_axi_arburst    (s_axi_arburst),
    .s_axi_arvalid    (s_axi_arvalid),
    .s_axi_arready    (s_axi_arready),
    .s_axi_rid        (s_axi_rid),
    .s_axi_rdata      (s_axi_rdata),
    .s_axi_rresp      (s_axi_rresp),
    .s_axi_rlast      (s_axi_rlast),
    .s_axi_rvalid     (s_axi_rvalid),
    .s_axi_rready     (s_axi_rready),
    .request_valid    (request_valid),
    .request_write    (stage_op[0].write),
    .request_rmw      (stage_op[0].rmw),
    .request_line     (stage_op[0].line),
    .response_valid   (response_valid),
    .response_error   (response_error),
    .response_reset   (response_reset),
    .err_valid        (err.valid),
    .err_code         (err.code),
    .write_outstanding(u_write.write_outstanding),
    .read_outstanding (u_read.read_outstanding)
);
