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
  localparam int NumTargets = NumChannels + 1 + NumInputs;
  localparam int EnvTarget = NumChannels;
  localparam int WeightTarget = NumChannels + 1;
  localparam int LineBytes = LineWidth / 8;
  localparam int WordWidth = $clog2(LineWidth / DataWidth);
  localparam int Rsp = MemRspLatency;

  localparam logic [RespWidth-1:0] RespOkay = 2'b00;
  localparam logic [RespWidth-1:0] RespSlvErr = 2'b10;
  localparam logic [RespWidth-1:0] RespDecErr = 2'b11;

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

  logic                             gather_valid;
  logic                             gather_taken;
  logic                             gather_memory;
  logic                             gather_bad;
  logic                             gather_full;
  logic      [      NumTargets-1:0] gather_target;
  logic      [MemLineAddrWidth-1:0] gather_line;
  logic      [       LineWidth-1:0] gather_data;
  logic      [       LineBytes-1:0] gather_strobe;
  logic      [  ErrDetailWidth-1:0] gather_detail;
  logic      [   BurstTagWidth-1:0] gather_tag;
  logic                             gather_last;
  logic                             write_log;
  logic                             write_logged;
  mem_op_t                          write_op;

  logic                             read_valid;
  logic                             read_memory;
  logic                             read_bad;
  logic      [      NumTargets-1:0] read_target;
  logic      [MemLineAddrWidth-1:0] read_line;
  logic      [  ErrDetailWidth-1:0] read_detail;
  logic                             read_last;
  logic                             read_first;
  logic      [         IdWidth-1:0] read_id;
  logic      [       WordWidth-1:0] read_word;
  mem_op_t                          read_op;

  logic                             hazard;
  logic                             writeback;
  logic                             write_request;
  logic                             read_request;
  logic                             grant_write;
  logic                             grant_read;
  logic                             prefer_write;
  mem_op_t                          writeback_op;
  logic      [               Rsp:0] stage_valid;
  mem_op_t                          stage_op       [     Rsp+1];
  mem_op_t                          done_op;

  logic      [      NumTargets-1:0] request_valid;
  logic      [      NumTargets-1:0] response_valid;
  logic      [      NumTargets-1:0] response_error;
  logic      [      NumTargets-1:0] response_reset;
  logic      [       LineWidth-1:0] response_data  [NumTargets];
  logic                             done_error;
  logic                             done_reset;
  logic      [       LineWidth-1:0] done_line;
  logic      [       DataWidth-1:0] done_word;
  logic      [       RespWidth-1:0] done_resp;
  logic                             write_done;
  logic                             read_done;

  logic                             event_burst;
  logic                             event_locked;
  err_code_e                        event_code;

  // ===========================================================================
  // Write path
  // ===========================================================================

  kq_mem_write #(
      .IdWidth   (IdWidth),
      .DataWidth (DataWidth),
      .LenWidth  (LenWidth),
      .SizeWidth (SizeWidth),
      .BurstWidth(BurstWidth),
      .RespWidth (RespWidth),
      .NumTargets(NumTargets),
      .MaxBursts (MaxBursts)
  ) u_write (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .op_valid     (gather_valid),
      .op_taken     (gather_taken),
      .op_memory    (gather_memory),
      .op_bad       (gather_bad),
      .op_full      (gather_full),
      .op_target    (gather_target),
      .op_line      (gather_line),
      .op_data      (gather_data),
      .op_strobe    (gather_strobe),
      .op_detail    (gather_detail),
      .op_tag       (gather_tag),
      .op_last      (gather_last),
      .done_valid   (write_done),
      .done_tag     (done_op.tag),
      .done_resp    (done_resp),
      .done_log     (write_log),
      .done_logged  (write_logged)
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
  // Read path
  // ===========================================================================

  kq_mem_read #(
      .IdWidth   (IdWidth),
      .DataWidth (DataWidth),
      .LenWidth  (LenWidth),
      .SizeWidth (SizeWidth),
      .BurstWidth(BurstWidth),
      .RespWidth (RespWidth),
      .NumTargets(NumTargets),
      .MaxBursts (MaxBursts)
  ) u_read (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .op_valid     (read_valid),
      .op_taken     (grant_read),
      .op_memory    (read_memory),
      .op_bad       (read_bad),
      .op_target    (read_target),
      .op_line      (read_line),
      .op_detail    (read_detail),
      .op_last      (read_last),
      .op_first     (read_first),
      .op_id        (read_id),
      .op_word      (read_word),
      .done_valid   (read_done),
      .done_id      (done_op.id),
      .done_word    (done_word),
      .done_resp    (done_resp),
      .done_last    (done_op.last)
  );

  assign read_op = '{
          from_write: 1'b0,
          memory: read_memory,
          bad: read_bad,
          target: read_target,
          write: 1'b0,
          rmw: 1'b0,
          line: read_line,
          data: '0,
          strobe: '0,
          detail: read_detail,
          tag: '0,
          last: read_last,
          first: read_first,
          id: read_id,
          word: read_word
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
  assign read_request = read_valid && !writeback;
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
  assign read_done = stage_valid[Rsp] && !done_op.from_write;

  // ===========================================================================
  // Error events
  // ===========================================================================

  // One operation completes per cycle, so at most one event is raised per
  // cycle. A bad burst logs once. A write burst logs its first refused line
  // only, because the beats of a line are refused together, while every
  // refused read beat logs on its own.
  assign event_burst = stage_valid[Rsp] && done_op.bad && (done_op.from_write || done_op.first);
  assign event_locked = stage_valid[Rsp] && done_op.memory && done_error &&
      (!done_op.from_write || !write_logged);
  assign write_log = event_locked && done_op.from_write;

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


endmodule
