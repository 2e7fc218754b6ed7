// =============================================================================
// kq_mem_port_tb.sv : random burst test of kq_mem_port
// =============================================================================

module kq_mem_port_tb;
  import kq_pkg::*;

  localparam int NumTargets = NumChannels + 1 + NumInputs;
  localparam int EnvTarget = NumChannels;
  localparam int WeightTarget = NumChannels + 1;
  localparam int TargetLines = 1 << MemLineAddrWidth;
  localparam int Epochs = 1000;
  localparam int EpochCycles = 20000;
  localparam int SettleCycles = 8;
  localparam int CompareEvery = 16;
  localparam int StreamBursts = 4;
  localparam int StreamSlack = 8;
  localparam int HotLines = 4;
  localparam int MinResetRefusals = 100;

  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;
  localparam logic [63:0] RefusedData = 64'hdead_beef_dead_beef;

  typedef struct {
    logic [3:0]  id;
    logic [19:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
  } address_t;

  typedef struct {
    logic [63:0] data;
    logic [7:0]  strobe;
    logic        last;
  } write_beat_t;

  typedef struct {
    logic [3:0] id;
    logic [1:0] resp;
  } write_response_t;

  typedef struct {
    logic [3:0]  id;
    logic [63:0] data;
    logic [1:0]  resp;
    logic        last;
    bit          check_data;
  } read_beat_t;

  logic        clk;
  logic        rst_n;
  int          cycle;
  int          errors;

  // ===========================================================================
  // Port signals
  // ===========================================================================

  logic [ 3:0] awid;
  logic [19:0] awaddr;
  logic [ 7:0] awlen;
  logic [ 2:0] awsize;
  logic [ 1:0] awburst;
  logic        awvalid;
  logic        awready;
  logic [63:0] wdata;
  logic [ 7:0] wstrb;
  logic        wlast;
  logic        wvalid;
  logic        wready;
  logic [ 3:0] bid;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
  logic [ 3:0] arid;
  logic [19:0] araddr;
  logic [ 7:0] arlen;
  logic [ 2:0] arsize;
  logic [ 1:0] arburst;
  logic        arvalid;
  logic        arready;
  logic [ 3:0] rid;
  logic [63:0] rdata;
  logic [ 1:0] rresp;
  logic        rlast;
  logic        rvalid;
  logic        rready;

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
  // Clock and watchdog
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ===========================================================================
  // Line memory targets
  // ===========================================================================

  logic [      NumTargets-1:0] target_valid;
  logic [      NumTargets-1:0] target_write;
  logic [      NumTargets-1:0] target_rmw;
  logic [MemLineAddrWidth-1:0] target_line     [   NumTargets];
  logic [       LineWidth-1:0] target_wdata    [   NumTargets];
  logic [      NumTargets-1:0] answer_valid    [MemRspLatency];
  logic [      NumTargets-1:0] answer_error    [MemRspLatency];
  logic [      NumTargets-1:0] answer_reset    [MemRspLatency];
  logic [       LineWidth-1:0] answer_data     [MemRspLatency] [ NumTargets];

  logic [       LineWidth-1:0] target_mem      [   NumTargets] [TargetLines];
  logic [       LineWidth-1:0] expect_mem      [   NumTargets] [TargetLines];
  bit                          rmw_open        [   NumTargets] [TargetLines];
  int                          rmw_count       [   NumTargets];
  bit                          lock_target     [   NumTargets];
  bit                          reset_target    [   NumTargets];
  bit                          reset_after_read[   NumTargets];
  int                          lock_modulus;
  int                          lock_residue;
  int                          full_writes;
  int                          rmw_reads;
  int                          rmw_writes;
  int                          plain_reads;
  int                          reset_refusals;
  int                          halves_refused;

  for (genvar c = 0; c < NumChannels; c++) begin : g_prog
    assign target_valid[c]       = prog_bus[c].valid;
    assign target_write[c]       = prog_bus[c].write;
    assign target_rmw[c]         = prog_bus[c].rmw;
    assign target_line[c]        = prog_bus[c].line;
    assign target_wdata[c]       = prog_bus[c].wdata;
    assign prog_bus[c].rsp_valid = answer_valid[MemRspLatency-1][c];
    assign prog_bus[c].rsp_error = answer_error[MemRspLatency-1][c];
    assign prog_bus[c].rsp_reset = answer_reset[MemRspLatency-1][c];
    assign prog_bus[c].rsp_rdata = answer_data[MemRspLatency-1][c];
  end

  assign target_valid[EnvTarget] = env_bus.valid;
  assign target_write[EnvTarget] = env_bus.write;
  assign target_rmw[EnvTarget]   = env_bus.rmw;
  assign target_line[EnvTarget]  = env_bus.line;
  assign target_wdata[EnvTarget] = env_bus.wdata;
  assign env_bus.rsp_valid       = answer_valid[MemRspLatency-1][EnvTarget];
  assign env_bus.rsp_error       = answer_error[MemRspLatency-1][EnvTarget];
  assign env_bus.rsp_reset       = answer_reset[MemRspLatency-1][EnvTarget];
  assign env_bus.rsp_rdata       = answer_data[MemRspLatency-1][EnvTarget];

  for (genvar i = 0; i < NumInputs; i++) begin : g_weights
    assign target_valid[WeightTarget+i] = weight_bus[i].valid;
    assign target_write[WeightTarget+i] = weight_bus[i].write;
    assign target_rmw[WeightTarget+i]   = weight_bus[i].rmw;
    assign target_line[WeightTarget+i]  = weight_bus[i].line;
    assign target_wdata[WeightTarget+i] = weight_bus[i].wdata;
    assign weight_bus[i].rsp_valid      = answer_valid[MemRspLatency-1][WeightTarget+i];
    assign weight_bus[i].rsp_error      = answer_error[MemRspLatency-1][WeightTarget+i];
    assign weight_bus[i].rsp_reset      = answer_reset[MemRspLatency-1][WeightTarget+i];
    assign weight_bus[i].rsp_rdata      = answer_data[MemRspLatency-1][WeightTarget+i];
  end

  function automatic bit line_locked(int target, int line);
    return lock_target[target] && (line % lock_modulus == lock_residue);
  endfunction

  function automatic bit line_refused(int target, int line);
    return reset_target[target] || line_locked(target, line);
  endfunction

  function automatic err_code_e refusal_code(int target);
    return reset_target[target] ? ERR_SOFT_RESET : ERR_MEM_LOCKED;
  endfunction

  // A target holds one open read-modify-write at a time and accepts a write
  // half whenever it accepted the read half, unless it entered a soft reset in
  // between. In a soft reset it refuses and flags every request.
  always @(posedge clk) begin
    for (int stage = MemRspLatency - 1; stage > 0; stage--) begin
      answer_valid[stage] <= answer_valid[stage-1];
      answer_error[stage] <= answer_error[stage-1];
      answer_reset[stage] <= answer_reset[stage-1];
      answer_data[stage]  <= answer_data[stage-1];
    end
    answer_valid[0] <= '0;
    answer_error[0] <= '0;
    answer_reset[0] <= '0;

    if (!rst_n) begin
      for (int stage = 0; stage < MemRspLatency; stage++) begin
        answer_valid[stage] <= '0;
      end
    end else begin
      for (int k = 0; k < NumTargets; k++) begin
        if (target_valid[k]) begin
          automatic int line = int'(target_line[k]);
          automatic bit refuse;

          if (target_write[k] && target_rmw[k]) begin
            refuse = !rmw_open[k][line] || reset_target[k];
            if (!rmw_open[k][line]) begin
              $display("FAIL cycle %0d: target %0d write half of line %0d without its read", cycle,
                       k, line);
              errors++;
            end
            rmw_count[k] -= int'(rmw_open[k][line]);
            rmw_open[k][line] = 1'b0;
            rmw_writes++;
          end else begin
            refuse = line_refused(k, line);
            if (target_rmw[k]) begin
              if (rmw_count[k] != 0) begin
                $display("FAIL cycle %0d: target %0d read half of line %0d with another open",
                         cycle, k, line);
                errors++;
              end
              rmw_open[k][line] = !refuse;
              rmw_count[k] += int'(!refuse);
              rmw_reads++;
              if (!refuse && reset_after_read[k]) begin
                reset_target[k] = 1'b1;
              end
            end else if (target_write[k]) begin
              full_writes++;
            end else begin
              plain_reads++;
            end
          end

          answer_valid[0][k] <= 1'b1;
          answer_error[0][k] <= refuse;
          answer_reset[0][k] <= refuse && reset_target[k];
          answer_data[0][k]  <= refuse ? {4{RefusedData}} : target_mem[k][line];
          reset_refusals += int'(refuse && reset_target[k]);
          if (target_write[k] && !refuse) begin
            target_mem[k][line] <= target_wdata[k];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Address map of the test
  // ===========================================================================

  // Returns the target, or -1 for an unmapped address, and the line.
  function automatic int map_address(logic [19:0] addr, output int line);
    line = 0;
    if (addr < 20'h2_0000) begin
      line = int'(addr[13:5]);
      return int'(addr[16:14]);
    end
    if (addr >= 20'h2_0000 && addr < 20'h2_8000) begin
      line = int'(addr[14:5]);
      return EnvTarget;
    end
    if (addr >= 20'h2_8000 && addr < 20'h2_8200) begin
      line = 1024 + int'(addr[8:5]);
      return EnvTarget;
    end
    if (addr >= 20'h3_0000 && addr < 20'h3_4000) begin
      line = int'(addr[12:5]);
      return WeightTarget + int'(addr[13]);
    end
    return -1;
  endfunction

  function automatic logic [19:0] beat_address(address_t request, int beat);
    int bytes;
    logic [19:0] aligned;
    if (request.burst == BurstFixed || beat == 0) begin
      return request.addr;
    end
    bytes   = 1 << request.size;
    aligned = request.addr & ~20'(bytes - 1);
    return aligned + 20'(beat * bytes);
  endfunction

  function automatic bit burst_bad(address_t request);
    return (request.burst != BurstFixed && request.burst != BurstIncr) || request.size > 3;
  endfunction

  // ===========================================================================
  // Traffic queues and expectations
  // ===========================================================================

  address_t        aw_queue       [$];
  write_beat_t     w_queue        [$];
  address_t        ar_queue       [$];
  write_response_t b_expect       [$];
  read_beat_t      r_expect       [$];
  int              expect_events  [int];
  int              seen_events    [int];

  int              aw_rate;
  int              w_rate;
  int              ar_rate;
  int              b_rate;
  int              r_rate;

  int              w_first_cycle;
  int              w_last_cycle;
  int              w_count;
  int              r_first_cycle;
  int              r_last_cycle;
  int              r_count;
  int              checked_beats;
  int              okay_writes;
  int              refused_writes;
  int              bad_bursts;
  int              unmapped_beats;

  function automatic int event_key(err_code_e code, logic [19:0] addr);
    return (int'(code) << 16) | int'(addr[19:4]);
  endfunction

  // ===========================================================================
  // Master
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      arvalid <= 1'b0;
      bready  <= 1'b0;
      rready  <= 1'b0;
    end else begin

      // AW
      if (awvalid && awready) begin
        awvalid <= 1'b0;
      end
      if ((!awvalid || awready) && aw_queue.size() > 0 && $urandom_range(99) < aw_rate) begin
        automatic address_t request = aw_queue.pop_front();
        awvalid <= 1'b1;
        awid    <= request.id;
        awaddr  <= request.addr;
        awlen   <= request.len;
        awsize  <= request.size;
        awburst <= request.burst;
      end

      // W
      if (wvalid && wready) begin
        wvalid <= 1'b0;
        w_count++;
        if (w_first_cycle < 0) begin
          w_first_cycle = cycle;
        end
        w_last_cycle = cycle;
      end
      if ((!wvalid || wready) && w_queue.size() > 0 && $urandom_range(99) < w_rate) begin
        automatic write_beat_t beat = w_queue.pop_front();
        wvalid <= 1'b1;
        wdata  <= beat.data;
        wstrb  <= beat.strobe;
        wlast  <= beat.last;
      end

      // AR
      if (arvalid && arready) begin
        arvalid <= 1'b0;
      end
      if ((!arvalid || arready) && ar_queue.size() > 0 && $urandom_range(99) < ar_rate) begin
        automatic address_t request = ar_queue.pop_front();
        arvalid <= 1'b1;
        arid    <= request.id;
        araddr  <= request.addr;
        arlen   <= request.len;
        arsize  <= request.size;
        arburst <= request.burst;
      end

      // B
      if (bvalid && bready) begin
        if (b_expect.size() == 0) begin
          $display("FAIL cycle %0d: B with ID %0d not expected", cycle, bid);
          errors++;
        end else begin
          automatic write_response_t response = b_expect.pop_front();
          if (bid !== response.id || bresp !== response.resp) begin
            $display("FAIL cycle %0d: B ID %0d resp %0d, expected ID %0d resp %0d", cycle, bid,
                     bresp, response.id, response.resp);
            errors++;
          end
        end
      end
      bready <= ($urandom_range(99) < b_rate);

      // R
      if (rvalid && rready) begin
        r_count++;
        if (r_first_cycle < 0) begin
          r_first_cycle = cycle;
        end
        r_last_cycle = cycle;
        if (r_expect.size() == 0) begin
          $display("FAIL cycle %0d: R with ID %0d not expected", cycle, rid);
          errors++;
        end else begin
          automatic read_beat_t beat = r_expect.pop_front();
          if (rid !== beat.id || rresp !== beat.resp || rlast !== beat.last ||
              (beat.check_data && rdata !== beat.data)) begin
            $display("FAIL cycle %0d: R ID %0d resp %0d last %0b data %h, expected %0d %0d %0b %h",
                     cycle, rid, rresp, rlast, rdata, beat.id, beat.resp, beat.last, beat.data);
            errors++;
          end
          if (beat.check_data) begin
            checked_beats++;
          end
        end
      end
      rready <= ($urandom_range(99) < r_rate);
    end
  end

  always @(posedge clk) begin
    if (rst_n && err_bus.valid) begin
      seen_events[(int'(err_bus.code)<<16)|int'(err_bus.detail)]++;
    end
  end

  // ===========================================================================
  // Burst generation
  // ===========================================================================

  logic [19:0] hot_addr[HotLines];

  function automatic logic [19:0] random_address();
    int pick;
    pick = $urandom_range(99);
    if (pick < 35) begin
      return hot_addr[$urandom_range(HotLines-1)] + 20'($urandom_range(63));
    end else if (pick < 60) begin
      return 20'($urandom_range(20'h1_ffff));
    end else if (pick < 75) begin
      return 20'h2_0000 + 20'($urandom_range(20'h7fff));
    end else if (pick < 85) begin
      return 20'h2_8000 + 20'($urandom_range(20'h1ff));
    end else if (pick < 95) begin
      return 20'h3_0000 + 20'($urandom_range(20'h3fff));
    end
    return 20'($urandom);
  endfunction

  function automatic address_t random_burst();
    address_t request;
    int pick;
    request.id = 4'($urandom);
    request.addr = random_address();

    pick = $urandom_range(99);
    request.burst = (pick < 80) ? BurstIncr : (pick < 95) ? BurstFixed :
        (pick < 98) ? BurstWrap : 2'b11;

    pick = $urandom_range(99);
    request.size = (pick < 75) ?
        3'd3 : (pick < 95) ? 3'($urandom_range(2)) : 3'($urandom_range(7, 4));

    pick = $urandom_range(99);
    request.len = (pick < 60) ? 8'($urandom_range(3)) : (pick < 90) ?
        8'($urandom_range(15)) : (pick < 99) ? 8'($urandom_range(63)) : 8'($urandom_range(255));

    // Whole lines, to exercise the full-line path
    if ($urandom_range(99) < 30 && request.burst == BurstIncr) begin
      request.size = 3'd3;
      request.addr[4:0] = '0;
      request.len = 8'(4 * $urandom_range(1, 4) - 1);
    end
    return request;
  endfunction

  // The expected memory is updated at once, and reads of any line written in
  // the same epoch are not compared, because their order against the writes is
  // free.
  task automatic plan_epoch(int bursts, int write_percent, bit random_bursts);
    address_t writes[$];
    address_t reads[$];
    bit dirty[int];

    for (int n = 0; n < bursts; n++) begin
      address_t request;
      if (random_bursts) begin
        request = random_burst();
      end else begin
        request.id    = 4'($urandom);
        request.addr  = 20'h2_0000 + 20'($urandom_range(20'h3fff)) & ~20'h1f;
        request.burst = BurstIncr;
        request.size  = 3'd3;
        request.len   = 8'(4 * $urandom_range(16, 64) - 1);
      end
      if ($urandom_range(99) < write_percent) begin
        writes.push_back(request);
      end else begin
        reads.push_back(request);
      end
    end

    foreach (writes[n]) begin
      for (int beat = 0; beat <= int'(writes[n].len); beat++) begin
        dirty[int'(beat_address(writes[n], beat))>>5] = 1'b1;
      end
    end

    // Reads against the memory before this epoch
    foreach (reads[n]) begin
      automatic address_t request = reads[n];
      automatic bit bad = burst_bad(request);
      ar_queue.push_back(request);
      if (bad) begin
        expect_events[event_key(ERR_MEM_BURST, request.addr)]++;
        bad_bursts++;
      end
      for (int beat = 0; beat <= int'(request.len); beat++) begin
        automatic read_beat_t expected;
        automatic logic [19:0] addr = beat_address(request, beat);
        automatic int line;
        automatic int target = map_address(addr, line);
        expected.id = request.id;
        expected.last = (beat == int'(request.len));
        expected.data = '0;
        expected.check_data = 1'b1;
        if (bad) begin
          expected.resp = RespSlvErr;
        end else if (target < 0) begin
          expected.resp = RespDecErr;
          unmapped_beats++;
        end else if (line_refused(target, line)) begin
          expected.resp = RespSlvErr;
          expect_events[event_key(refusal_code(target), addr)]++;
        end else begin
          expected.resp = RespOkay;
          expected.data = expect_mem[target][line][64*int'(addr[4:3])+:64];
          expected.check_data = !dirty.exists(int'(addr) >> 5);
        end
        r_expect.push_back(expected);
      end
    end

    // Writes, applied in AW order
    foreach (writes[n]) begin
      automatic address_t request = writes[n];
      automatic bit bad = burst_bad(request);
      automatic bit logged = 1'b0;
      automatic write_response_t response;
      aw_queue.push_back(request);
      response.id   = request.id;
      response.resp = RespOkay;
      if (bad) begin
        expect_events[event_key(ERR_MEM_BURST, request.addr)]++;
        response.resp = RespSlvErr;
        bad_bursts++;
      end
      for (int beat = 0; beat <= int'(request.len); beat++) begin
        automatic write_beat_t data_beat;
        automatic logic [19:0] addr = beat_address(request, beat);
        automatic int line;
        automatic int target = map_address(addr, line);
        data_beat.data   = {$urandom, $urandom};
        data_beat.strobe = (!random_bursts || $urandom_range(99) < 40) ? 8'hff : 8'($urandom);
        data_beat.last   = (beat == int'(request.len));
        w_queue.push_back(data_beat);
        if (bad) begin
          continue;
        end
        if (target < 0) begin
          response.resp = RespDecErr;
          unmapped_beats++;
        end else if (line_refused(target, line)) begin
          if (response.resp != RespDecErr) begin
            response.resp = RespSlvErr;
          end
          if (!logged) begin
            expect_events[event_key(refusal_code(target), addr)]++;
            logged = 1'b1;
          end
          refused_writes++;
        end else begin
          for (int b = 0; b < 8; b++) begin
            if (data_beat.strobe[b]) begin
              expect_mem[target][line][64*int'(addr[4:3])+8*b+:8] = data_beat.data[8*b+:8];
            end
          end
          okay_writes++;
        end
      end
      b_expect.push_back(response);
    end
  endtask

  // ===========================================================================
  // Epochs
  // ===========================================================================

  task automatic wait_quiet(int epoch);
    int start = cycle;
    while (aw_queue.size() > 0 || w_queue.size() > 0 || ar_queue.size() > 0 ||
           b_expect.size() > 0 || r_expect.size() > 0 || awvalid || wvalid || arvalid) begin
      @(posedge clk);
      if (cycle - start > EpochCycles) begin
        $display("FAIL epoch %0d: traffic stuck, %0d B and %0d R outstanding", epoch,
                 b_expect.size(), r_expect.size());
        $fatal(1);
      end
    end
    repeat (SettleCycles) @(posedge clk);
  endtask

  task automatic check_events(int epoch);
    foreach (expect_events[key]) begin
      if (!seen_events.exists(key) || seen_events[key] != expect_events[key]) begin
        $display("FAIL epoch %0d: event code %h detail %h seen %0d times, expected %0d", epoch,
                 key >> 16, key & 32'hffff, seen_events.exists(key) ? seen_events[key] : 0,
                 expect_events[key]);
        errors++;
      end
    end
    foreach (seen_events[key]) begin
      if (!expect_events.exists(key)) begin
        $display("FAIL epoch %0d: unexpected event code %h detail %h", epoch, key >> 16,
                 key & 32'hffff);
        errors++;
      end
    end
    expect_events.delete();
    seen_events.delete();
  endtask

  task automatic check_memory(int epoch);
    for (int k = 0; k < NumTargets; k++) begin
      for (int line = 0; line < TargetLines; line++) begin
        if (target_mem[k][line] !== expect_mem[k][line]) begin
          $display("FAIL epoch %0d: target %0d line %0d holds %h, expected %h", epoch, k, line,
                   target_mem[k][line], expect_mem[k][line]);
          errors++;
          return;
        end
      end
    end
  endtask

  task automatic set_rates(int percent);
    aw_rate = percent;
    w_rate  = percent;
    ar_rate = percent;
    b_rate  = percent;
    r_rate  = percent;
  endtask

  task automatic reset_port(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic clear_locks();
    for (int k = 0; k < NumTargets; k++) begin
      lock_target[k]      = 1'b0;
      reset_target[k]     = 1'b0;
      reset_after_read[k] = 1'b0;
    end
    lock_modulus = 1;
    lock_residue = 0;
  endtask

  // A weight input that enters its readout reset between the halves of a
  // read-modify-write refuses the write half. The beat must then be logged as
  // a soft reset and leave the line as it was.
  task automatic reset_between_halves_epoch(int epoch);
    address_t request;
    write_beat_t data_beat;
    write_response_t response;
    int target;
    int line;

    clear_locks();
    set_rates($urandom_range(20, 100));
    request.id       = 4'($urandom);
    request.addr     = (20'h3_0000 + 20'($urandom_range(20'h3fff))) & ~20'h7;
    request.len      = '0;
    request.size     = 3'd3;
    request.burst    = BurstIncr;
    target           = map_address(request.addr, line);

    data_beat.data   = {$urandom, $urandom};
    data_beat.strobe = 8'($urandom_range(1, 254));
    data_beat.last   = 1'b1;
    response.id      = request.id;
    response.resp    = RespSlvErr;
    aw_queue.push_back(request);
    w_queue.push_back(data_beat);
    b_expect.push_back(response);
    expect_events[event_key(ERR_SOFT_RESET, request.addr)]++;
    reset_after_read[target] = 1'b1;

    wait_quiet(epoch);
    check_events(epoch);
    if (!reset_target[target]) begin
      $display("FAIL epoch %0d: read half of line %0d never reached target %0d", epoch, line,
               target);
      errors++;
    end
    clear_locks();
    halves_refused++;
  endtask

  // Full-line bursts with nothing held back must move a beat every cycle.
  task automatic stream_epoch(int epoch, bit write);
    int beats;
    int full_before;
    int rmw_before;
    clear_locks();
    set_rates(100);
    w_first_cycle = -1;
    r_first_cycle = -1;
    w_count = 0;
    r_count = 0;
    full_before = full_writes;
    rmw_before = rmw_reads;
    plan_epoch(StreamBursts, write ? 100 : 0, 1'b0);
    wait_quiet(epoch);
    beats = write ? w_count : r_count;
    if (write) begin
      if (w_last_cycle - w_first_cycle + 1 > beats + StreamSlack) begin
        $display("FAIL epoch %0d: %0d write beats took %0d cycles", epoch, beats,
                 w_last_cycle - w_first_cycle + 1);
        errors++;
      end
      if (full_writes - full_before != beats / 4 || rmw_reads != rmw_before) begin
        $display("FAIL epoch %0d: %0d write beats gave %0d full and %0d partial lines", epoch,
                 beats, full_writes - full_before, rmw_reads - rmw_before);
        errors++;
      end
    end else if (r_last_cycle - r_first_cycle + 1 > beats + StreamSlack) begin
      $display("FAIL epoch %0d: %0d read beats took %0d cycles", epoch, beats,
               r_last_cycle - r_first_cycle + 1);
      errors++;
    end
    $display("epoch %0d: %0s stream of %0d beats in %0d cycles", epoch, write ? "write" : "read",
             beats, write ? w_last_cycle - w_first_cycle + 1 : r_last_cycle - r_first_cycle + 1);
  endtask

  initial begin
    cycle          = 0;
    errors         = 0;
    checked_beats  = 0;
    okay_writes    = 0;
    refused_writes = 0;
    bad_bursts     = 0;
    unmapped_beats = 0;
    full_writes    = 0;
    rmw_reads      = 0;
    rmw_writes     = 0;
    plain_reads    = 0;
    reset_refusals = 0;
    halves_refused = 0;
    rst_n          = 1'b0;
    clear_locks();
    set_rates(50);

    for (int k = 0; k < NumTargets; k++) begin
      for (int line = 0; line < TargetLines; line++) begin
        for (int word = 0; word < LineWidth / 32; word++) begin
          target_mem[k][line][32*word+:32] = $urandom;
        end
        expect_mem[k][line] = target_mem[k][line];
        rmw_open[k][line]   = 1'b0;
      end
      rmw_count[k] = 0;
    end

    reset_port(4);

    for (int epoch = 0; epoch < Epochs; epoch++) begin
      if (epoch % 50 == 0) begin
        stream_epoch(epoch, 1'b1);
        stream_epoch(epoch, 1'b0);
      end
      if (epoch % 10 == 5) begin
        reset_between_halves_epoch(epoch);
      end

      // Locks and rates change only while the port is idle
      for (int k = 0; k < NumTargets; k++) begin
        lock_target[k]  = ($urandom_range(99) < 20);
        reset_target[k] = (k >= WeightTarget && $urandom_range(99) < 25);
      end
      lock_modulus = $urandom_range(1, 3);
      lock_residue = $urandom_range(lock_modulus - 1);
      aw_rate = $urandom_range(20, 100);
      w_rate = $urandom_range(20, 100);
      ar_rate = $urandom_range(20, 100);
      b_rate = $urandom_range(20, 100);
      r_rate = $urandom_range(20, 100);
      for (int n = 0; n < HotLines; n++) begin
        hot_addr[n] = random_address() & ~20'h1f;
      end

      plan_epoch($urandom_range(1, 24), $urandom_range(0, 100), 1'b1);
      wait_quiet(epoch);
      check_events(epoch);
      if (epoch % CompareEvery == CompareEvery - 1) begin
        check_memory(epoch);
      end
      if ($urandom_range(99) < 5) begin
        reset_port($urandom_range(1, 4));
      end
      if (errors > 20) begin
        break;
      end
    end
    check_memory(Epochs);

    $display("kq_mem_port_tb: %0d beats compared, %0d written, %0d refused, %0d unmapped",
             checked_beats, okay_writes, refused_writes, unmapped_beats);
    $display("kq_mem_port_tb: %0d bad bursts, lines %0d full, %0d+%0d rmw halves, %0d read",
             bad_bursts, full_writes, rmw_reads, rmw_writes, plain_reads);
    $display("kq_mem_port_tb: %0d answers refused in reset, %0d write halves among them",
             reset_refusals, halves_refused);
    if (reset_refusals < MinResetRefusals) begin
      $display("FAIL kq_mem_port_tb: fewer than %0d refusals in reset", MinResetRefusals);
      errors++;
    end
    if (errors == 0) begin
      $display("PASS kq_mem_port_tb (%0d cycles, %0d epochs)", cycle, Epochs);
      $finish;
    end else begin
      $display("FAIL kq_mem_port_tb: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
