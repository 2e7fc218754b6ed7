// =============================================================================
// kq_host_regs_tb.sv : random access test of kq_host_regs and kq_reg_xbar
// =============================================================================

module kq_host_regs_tb;
  import kq_pkg::*;

  localparam int NumTargets = 5;
  localparam logic [15:0] TargetBase[NumTargets] = '{
      16'h0100,
      16'h0200,
      16'h0300,
      16'h1000,
      16'h1700
  };
  localparam int TargetWords = 16;
  localparam int Cycles = 200000;
  localparam int ResetPerMille = 1;
  localparam int ResponseDelay = 3;
  localparam int EventDelay = 2;
  localparam int MinAccesses = 20000;

  // Target register offsets with a special meaning in the test
  localparam logic [7:0] LockControl = 8'h3c;
  localparam logic [7:0] LockedFirst = 8'h10;
  localparam logic [7:0] LockedLast = 8'h1c;
  localparam logic [7:0] NonZero = 8'h20;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  typedef struct {
    logic        write;
    logic [15:0] addr;
    logic [31:0] wdata;
    logic [3:0]  wstrb;
  } access_t;

  typedef struct {
    int          cycle;
    logic [1:0]  resp;
    logic [31:0] rdata;
  } response_t;

  typedef struct {
    int          cycle;
    int          target;
    logic        write;
    logic [15:0] addr;
    logic [31:0] wdata;
  } request_t;

  typedef struct {
    int          cycle;
    err_code_e   code;
    logic [15:0] detail;
  } event_t;

  logic        clk;
  logic        rst_n;
  int          cycle;
  int          errors;

  // ===========================================================================
  // Design
  // ===========================================================================

  logic [15:0] awaddr;
  logic        awvalid;
  logic        awready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        wvalid;
  logic        wready;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
  logic [15:0] araddr;
  logic        arvalid;
  logic        arready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        rvalid;
  logic        rready;

  kq_reg_if host_bus ();
  kq_reg_if target_bus[NumTargets] ();
  kq_err_if err_bus ();

  kq_host_regs u_host (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (awaddr),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_bresp  (bresp),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_araddr (araddr),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .bus           (host_bus),
      .err           (err_bus)
  );

  kq_reg_xbar #(
      .NumTargets(NumTargets),
      .WindowBase(TargetBase)
  ) u_xbar (
      .host   (host_bus),
      .targets(target_bus)
  );

  // ===========================================================================
  // Clock and reset
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle < 4) begin
      rst_n <= 1'b0;
    end else if (cycle < Cycles) begin
      rst_n <= ($urandom_range(999) >= ResetPerMille);
    end else begin
      rst_n <= 1'b1;
    end
  end

  // ===========================================================================
  // Targets
  // ===========================================================================

  // Registers of the targets as seen by the host, kept in the test model
  logic     [31:0] model_regs     [NumTargets] [TargetWords];
  logic     [31:0] model_scratch;
  request_t        request_expect [         $];
  int              locked_writes;
  int              refused_values;

  function automatic bit offset_locked(int target, logic [7:0] offset);
    return model_regs[target][LockControl[5:2]][0] && offset >= LockedFirst && offset <= LockedLast;
  endfunction

  // Each target answers in the cycle after its request and drives noise on
  // every response field while it does not answer.
  for (genvar k = 0; k < NumTargets; k++) begin : g_target
    logic [31:0] regs[TargetWords];

    always @(posedge clk) begin
      target_bus[k].ack        <= 1'b0;
      target_bus[k].error      <= 1'($urandom);
      target_bus[k].error_code <= err_code_e'($urandom);
      target_bus[k].rdata      <= $urandom;

      if (!rst_n) begin
        for (int word = 0; word < TargetWords; word++) begin
          regs[word] <= '0;
        end
      end else if (target_bus[k].valid) begin
        automatic logic [7:0] offset = target_bus[k].addr[7:0];

        if (request_expect.size() == 0) begin
          $display("FAIL cycle %0d: target %0d request not expected", cycle, k);
          errors++;
        end else begin
          automatic request_t expected = request_expect.pop_front();
          if (expected.cycle != cycle || expected.target != k ||
              expected.write != target_bus[k].write || expected.addr != target_bus[k].addr ||
              (expected.write && expected.wdata != target_bus[k].wdata)) begin
            $display("FAIL cycle %0d: target %0d request %0b %h %h, expected %0d %0b %h %h in %0d",
                     cycle, k, target_bus[k].write, target_bus[k].addr, target_bus[k].wdata,
                     expected.target, expected.write, expected.addr, expected.wdata,
                     expected.cycle);
            errors++;
          end
        end

        if (offset < 8'(4 * TargetWords)) begin
          target_bus[k].ack   <= 1'b1;
          target_bus[k].error <= 1'b0;
          if (target_bus[k].write) begin
            if (regs[LockControl[5:2]][0] && offset >= LockedFirst && offset <= LockedLast) begin
              target_bus[k].error      <= 1'b1;
              target_bus[k].error_code <= ERR_REG_LOCKED;
            end else if (offset == NonZero && target_bus[k].wdata == '0) begin
              target_bus[k].error      <= 1'b1;
              target_bus[k].error_code <= ERR_REG_VALUE;
            end else begin
              regs[offset[5:2]] <= target_bus[k].wdata;
            end
          end else begin
            target_bus[k].rdata <= regs[offset[5:2]];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Expected results
  // ===========================================================================

  response_t b_expect[$];
  response_t r_expect[$];
  event_t    event_expect[$];

  function automatic int target_of(logic [15:0] addr);
    for (int k = 0; k < NumTargets; k++) begin
      if (addr[15:8] == TargetBase[k][15:8]) begin
        return k;
      end
    end
    return -1;
  endfunction

  // Called in the accept cycle, in acceptance order
  task automatic accept(access_t access);
    automatic logic [15:0] addr = {access.addr[15:2], 2'b00};
    automatic logic [7:0] offset = addr[7:0];
    automatic int target = target_of(addr);
    automatic response_t response;
    automatic request_t request;

    response.cycle = cycle + ResponseDelay;
    response.resp  = RespOkay;
    response.rdata = '0;

    if (access.write && access.wstrb != 4'hf) begin
      response.resp = RespSlvErr;
      event_expect.push_back('{cycle + EventDelay, ERR_REG_VALUE, addr});
    end else if (addr[15:8] == 8'h00) begin
      if (offset == RegId) begin
        response.rdata = BlockId;
      end else if (offset == RegVersion) begin
        response.rdata = BlockVersion;
      end else if (offset == RegScratch) begin
        response.rdata = model_scratch;
        if (access.write) begin
          model_scratch = access.wdata;
        end
      end else begin
        response.resp = RespDecErr;
      end
    end else begin
      if (target >= 0) begin
        request = '{cycle + 1, target, access.write, addr, access.wdata};
        request_expect.push_back(request);
      end
      if (target < 0 || offset >= 8'(4 * TargetWords)) begin
        response.resp = RespDecErr;
      end else if (access.write) begin
        if (offset_locked(target, offset)) begin
          response.resp = RespSlvErr;
          event_expect.push_back('{cycle + EventDelay, ERR_REG_LOCKED, addr});
          locked_writes++;
        end else if (offset == NonZero && access.wdata == '0) begin
          response.resp = RespSlvErr;
          event_expect.push_back('{cycle + EventDelay, ERR_REG_VALUE, addr});
          refused_values++;
        end else begin
          model_regs[target][offset[5:2]] = access.wdata;
        end
      end else begin
        response.rdata = model_regs[target][offset[5:2]];
      end
    end

    if (access.write) begin
      response.rdata = '0;
      b_expect.push_back(response);
    end else begin
      r_expect.push_back(response);
    end
  endtask

  // ===========================================================================
  // Master
  // ===========================================================================

  access_t write_access;
  access_t read_access;
  bit      write_busy;
  bit      write_issue;
  bit      read_busy;
  bit      read_issue;
  int      aw_delay;
  int      w_delay;
  int      ar_delay;
  int      ready_percent;
  bit      write_seen_last;
  int      accesses;
  int      decode_errors;
  int      stalled_reads;
  int      withdrawn_reads;

  function automatic access_t random_access(bit write);
    access_t access;
    int pick = $urandom_range(99);
    access.write = write;
    if (pick < 10) begin
      access.addr = 16'($urandom_range(16'h10));
    end else if (pick < 80) begin
      access.addr = TargetBase[$urandom_range(NumTargets-1)] + 16'($urandom_range(8'h4f));
      if ($urandom_range(99) < 30) begin
        access.addr[7:0] = ($urandom_range(1) == 0) ? LockControl : NonZero;
      end
    end else if (pick < 90) begin
      access.addr = 16'h0500 + 16'($urandom_range(16'h00ff));
    end else begin
      access.addr = 16'($urandom);
    end
    access.wdata = ($urandom_range(99) < 20) ? 32'($urandom_range(1)) : $urandom;
    access.wstrb = ($urandom_range(99) < 90) ? 4'hf : 4'($urandom);
    return access;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid     <= 1'b0;
      wvalid      <= 1'b0;
      arvalid     <= 1'b0;
      bready      <= 1'b0;
      rready      <= 1'b0;
      write_busy  <= 1'b0;
      write_issue <= 1'b0;
      read_busy   <= 1'b0;
      read_issue  <= 1'b0;
      model_scratch = '0;
      for (int k = 0; k < NumTargets; k++) begin
        for (int word = 0; word < TargetWords; word++) begin
          model_regs[k][word] = '0;
        end
      end
      b_expect.delete();
      r_expect.delete();
      request_expect.delete();
      event_expect.delete();
    end else begin

      // Accepts, checked in the accept cycle
      if (awvalid && awready) begin
        if (!(wvalid && wready)) begin
          $display("FAIL cycle %0d: AW accepted without W", cycle);
          errors++;
        end
        accept(write_access);
        awvalid     <= 1'b0;
        wvalid      <= 1'b0;
        write_issue <= 1'b0;
        accesses++;
      end
      if (arvalid && arready) begin
        if (write_seen_last || awvalid || wvalid) begin
          $display("FAIL cycle %0d: read accepted ahead of a waiting write", cycle);
          errors++;
        end
        accept(read_access);
        arvalid    <= 1'b0;
        read_issue <= 1'b0;
        accesses++;
      end
      if (arvalid && !arready && (awvalid || wvalid)) begin
        stalled_reads++;
      end
      if (u_host.arready_q && (awvalid || wvalid)) begin
        withdrawn_reads++;
      end
      write_seen_last = awvalid || wvalid;

      // Responses
      if (bvalid && b_expect.size() > 0 && b_expect[0].cycle >= 0) begin
        if (b_expect[0].cycle != cycle) begin
          $display("FAIL cycle %0d: B valid, expected first in %0d", cycle, b_expect[0].cycle);
          errors++;
        end
        b_expect[0].cycle = -1;
      end
      if (rvalid && r_expect.size() > 0 && r_expect[0].cycle >= 0) begin
        if (r_expect[0].cycle != cycle) begin
          $display("FAIL cycle %0d: R valid, expected first in %0d", cycle, r_expect[0].cycle);
          errors++;
        end
        r_expect[0].cycle = -1;
      end
      if (bvalid && bready) begin
        automatic response_t expected = b_expect.pop_front();
        if (bresp !== expected.resp) begin
          $display("FAIL cycle %0d: BRESP %0d, expected %0d", cycle, bresp, expected.resp);
          errors++;
        end
        write_busy <= 1'b0;
      end
      if (rvalid && rready) begin
        automatic response_t expected = r_expect.pop_front();
        if (rresp !== expected.resp || rdata !== expected.rdata) begin
          $display("FAIL cycle %0d: RRESP %0d data %h, expected %0d %h", cycle, rresp, rdata,
                   expected.resp, expected.rdata);
          errors++;
        end
        if (rresp == RespDecErr) begin
          decode_errors++;
        end
        read_busy <= 1'b0;
      end
      bready <= ($urandom_range(99) < ready_percent);
      rready <= ($urandom_range(99) < ready_percent);

      // New accesses, AW and W with their own delays
      if (!write_busy && $urandom_range(99) < 30) begin
        write_access <= random_access(1'b1);
        write_busy   <= 1'b1;
        write_issue  <= 1'b1;
        aw_delay     <= $urandom_range(3);
        w_delay      <= $urandom_range(3);
      end
      if (write_issue && !(awvalid && awready)) begin
        if (aw_delay == 0 && !awvalid) begin
          awvalid <= 1'b1;
          awaddr  <= write_access.addr;
        end else if (aw_delay > 0) begin
          aw_delay <= aw_delay - 1;
        end
        if (w_delay == 0 && !wvalid) begin
          wvalid <= 1'b1;
          wdata  <= write_access.wdata;
          wstrb  <= write_access.wstrb;
        end else if (w_delay > 0) begin
          w_delay <= w_delay - 1;
        end
      end
      if (!read_busy && $urandom_range(99) < 30) begin
        read_access <= random_access(1'b0);
        read_busy   <= 1'b1;
        read_issue  <= 1'b1;
        ar_delay    <= $urandom_range(3);
      end
      if (read_issue && !(arvalid && arready)) begin
        if (ar_delay == 0 && !arvalid) begin
          arvalid <= 1'b1;
          araddr  <= read_access.addr;
        end else if (ar_delay > 0) begin
          ar_delay <= ar_delay - 1;
        end
      end
      if (cycle % 256 == 0) begin
        ready_percent = $urandom_range(20, 100);
      end
    end
  end

  // ===========================================================================
  // Error events
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      if (err_bus.valid) begin
        if (event_expect.size() == 0) begin
          $display("FAIL cycle %0d: event %h %h not expected", cycle, err_bus.code, err_bus.detail);
          errors++;
        end else begin
          automatic event_t expected = event_expect.pop_front();
          if (expected.cycle != cycle || expected.code != err_bus.code ||
              expected.detail != err_bus.detail) begin
            $display("FAIL cycle %0d: event %h %h, expected %h %h in %0d", cycle, err_bus.code,
                     err_bus.detail, expected.code, expected.detail, expected.cycle);
            errors++;
          end
        end
      end else if (event_expect.size() > 0 && event_expect[0].cycle <= cycle) begin
        $display("FAIL cycle %0d: event %h %h missing", cycle, event_expect[0].code,
                 event_expect[0].detail);
        void'(event_expect.pop_front());
        errors++;
      end
    end
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  initial begin
    cycle           = 0;
    errors          = 0;
    accesses        = 0;
    decode_errors   = 0;
    stalled_reads   = 0;
    withdrawn_reads = 0;
    locked_writes   = 0;
    refused_values  = 0;
    ready_percent   = 50;
    rst_n           = 1'b0;

    wait (cycle == Cycles + 16);
    if (accesses < MinAccesses || locked_writes == 0 || refused_values == 0 ||
        stalled_reads == 0 || withdrawn_reads == 0) begin
      $display("FAIL kq_host_regs_tb: %0d accesses, %0d locked, %0d refused, %0d stalled reads",
               accesses, locked_writes, refused_values, stalled_reads);
      $display("FAIL kq_host_regs_tb: ARREADY withdrawn %0d times", withdrawn_reads);
      errors++;
    end

    $display("kq_host_regs_tb: %0d accesses, %0d locked, %0d refused values, %0d decode errors",
             accesses, locked_writes, refused_values, decode_errors);
    $display("kq_host_regs_tb: %0d reads held behind a write, %0d withdrawn", stalled_reads,
             withdrawn_reads);
    if (errors == 0) begin
      $display("PASS kq_host_regs_tb (%0d cycles)", cycle);
      $finish;
    end else begin
      $display("FAIL kq_host_regs_tb: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
