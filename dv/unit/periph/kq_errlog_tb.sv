// =============================================================================
// kq_errlog_tb.sv : slot, drop, drain order and register test of kq_errlog
// =============================================================================

module kq_errlog_tb;
  import kq_pkg::*;

  localparam int Cycles = 200000;
  localparam int WatchdogCycles = Cycles + 100;
  localparam int ResetCycles = 4;
  localparam int ResetPerMillion = 20;
  localparam int PhaseCycles = 1024;
  localparam int LogDepth = 16;
  localparam int IrqCauses = 6;
  localparam int MinCover = 50;
  localparam int Words = 8;

  localparam int NumMeasLanes = NumChannels + NumInputs;
  localparam int LaneTimebase = NumChannels;
  localparam int LaneTrigger = LaneTimebase + 1;
  localparam int LaneHostReg = LaneTrigger + NumTriggers;
  localparam int LaneHostMem = LaneHostReg + 1;
  localparam int LaneReadout = LaneHostMem + 1;
  localparam int LaneMeas = LaneReadout + NumInputs;
  localparam int LaneCapture = LaneMeas + NumMeasLanes;
  localparam int LaneLink = LaneCapture + 1;
  localparam int NumLanes = LaneLink + NumLinkLanes;

  localparam logic [15:0] Window = RegErrlogBase;
  localparam logic [RegDataWidth-1:0] DropsMax = '1;

  typedef struct {
    time_t                     stamp;
    int                        source;
    err_code_e                 code;
    logic [ErrDetailWidth-1:0] detail;
  } record_t;

  logic                           clk;
  logic                           rst_n;
  int                             cycle;
  int                             errors;

  time_t                          now;
  logic                           irq_o;
  logic      [      NumLanes-1:0] event_valid;
  err_code_e                      event_code  [NumLanes];
  logic      [ErrDetailWidth-1:0] event_detail[NumLanes];

  kq_err_if lanes[NumLanes] ();
  kq_err_if channel_err[NumChannels] ();
  kq_err_if timebase_err ();
  kq_err_if trigger_err[NumTriggers] ();
  kq_err_if host_reg_err ();
  kq_err_if host_mem_err ();
  kq_err_if readout_err[NumInputs] ();
  kq_err_if meas_err[NumMeasLanes] ();
  kq_err_if capture_err ();
  kq_err_if link_err[NumLinkLanes] ();
  kq_reg_if regs ();
  kq_run_if run ();

  kq_errlog u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .now              (now),
      .channels         (channel_err),
      .timebase         (timebase_err),
      .triggers         (trigger_err),
      .host_reg         (host_reg_err),
      .host_mem         (host_mem_err),
      .readout          (readout_err),
      .meas             (meas_err),
      .capture          (capture_err),
      .link             (link_err),
      .regs             (regs),
      .run              (run),
      .capture_threshold(1'b0),
      .capture_overflow (1'b0),
      .capture_error    (1'b0),
      .irq_o            (irq_o)
  );

  // Lanes in the order of the specification's lane table
  for (genvar c = 0; c < NumChannels; c++) begin : g_channel
    assign channel_err[c].valid  = event_valid[c];
    assign channel_err[c].code   = event_code[c];
    assign channel_err[c].detail = event_detail[c];
  end
  for (genvar n = 0; n < NumTriggers; n++) begin : g_trigger
    assign trigger_err[n].valid  = event_valid[LaneTrigger+n];
    assign trigger_err[n].code   = event_code[LaneTrigger+n];
    assign trigger_err[n].detail = event_detail[LaneTrigger+n];
  end
  for (genvar i = 0; i < NumInputs; i++) begin : g_readout
    assign readout_err[i].valid  = event_valid[LaneReadout+i];
    assign readout_err[i].code   = event_code[LaneReadout+i];
    assign readout_err[i].detail = event_detail[LaneReadout+i];
  end
  for (genvar m = 0; m < NumMeasLanes; m++) begin : g_meas
    assign meas_err[m].valid  = event_valid[LaneMeas+m];
    assign meas_err[m].code   = event_code[LaneMeas+m];
    assign meas_err[m].detail = event_detail[LaneMeas+m];
  end
  for (genvar k = 0; k < NumLinkLanes; k++) begin : g_link
    assign link_err[k].valid  = event_valid[LaneLink+k];
    assign link_err[k].code   = event_code[LaneLink+k];
    assign link_err[k].detail = event_detail[LaneLink+k];
  end
  assign timebase_err.valid  = event_valid[LaneTimebase];
  assign timebase_err.code   = event_code[LaneTimebase];
  assign timebase_err.detail = event_detail[LaneTimebase];
  assign host_reg_err.valid  = event_valid[LaneHostReg];
  assign host_reg_err.code   = event_code[LaneHostReg];
  assign host_reg_err.detail = event_detail[LaneHostReg];
  assign host_mem_err.valid  = event_valid[LaneHostMem];
  assign host_mem_err.code   = event_code[LaneHostMem];
  assign host_mem_err.detail = event_detail[LaneHostMem];
  assign capture_err.valid   = event_valid[LaneCapture];
  assign capture_err.code    = event_code[LaneCapture];
  assign capture_err.detail  = event_detail[LaneCapture];

  function automatic int lane_source(int lane);
    if (lane < LaneTimebase) return lane;
    if (lane < LaneTrigger) return int'(SRC_TIMEBASE);
    if (lane < LaneHostReg) return int'(SRC_TRIGGER);
    if (lane < LaneHostMem) return int'(SRC_HOST_REG);
    if (lane < LaneReadout) return int'(SRC_HOST_MEM);
    if (lane < LaneMeas) return int'(SRC_RO0) + lane - LaneReadout;
    if (lane < LaneCapture) return int'(SRC_MEAS);
    if (lane < LaneLink) return int'(SRC_CAPTURE);
    return int'(SRC_LINK);
  endfunction

  // ===========================================================================
  // Clock and watchdog
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL kq_errlog_tb: watchdog expired at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // ===========================================================================
  // Reference model
  // ===========================================================================

  bit                          occupied        [NumLanes];
  record_t                     slot            [NumLanes];
  record_t                     log_queue       [       $];
  int                          last_grant;
  logic    [ RegDataWidth-1:0] drops;
  int                          drop_last;
  logic    [NumErrSources-1:0] sticky;
  logic                        halted_cause;
  logic                        done_cause;
  logic    [    IrqCauses-1:0] irq_enable;
  logic    [  NumChannels-1:0] halted_last;
  logic    [  NumChannels-1:0] done_last;

  logic                        expect_irq;
  logic                        expect_ack;
  logic    [ RegDataWidth-1:0] expect_rdata;
  bit                          checking;

  int                          event_percent   [NumLanes];
  int                          pop_percent;
  int                          request_percent;
  int                          drop_cover;
  int                          full_cover;
  int                          both_cover;
  int                          full_pop_cover;
  int                          full_take_cover;
  int                          pop_cover;
  int                          contend_cover;
  int                          irq_cover;
  int                          refill_cover;
  int                          link_cover;
  int                          wrap_cover;

  task automatic reset_model();
    for (int lane = 0; lane < NumLanes; lane++) begin
      occupied[lane] = 1'b0;
    end
    log_queue.delete();
    last_grant   = NumLanes - 1;
    drops        = '0;
    drop_last    = 0;
    sticky       = '0;
    halted_cause = 1'b0;
    done_cause   = 1'b0;
    irq_enable   = '0;
    halted_last  = '0;
    done_last    = '0;
    expect_irq   = 1'b0;
    expect_ack   = 1'b0;
    expect_rdata = '0;
  endtask

  function automatic logic [RegDataWidth-1:0] info_word(record_t entry);
    logic [RegDataWidth-1:0] word;
    word        = '0;
    word[31]    = 1'b1;
    word[28:24] = 5'(entry.source);
    word[23:16] = entry.code;
    word[15:0]  = entry.detail;
    return word;
  endfunction

  task automatic check_outputs();
    if (irq_o !== expect_irq) begin
      $display("FAIL cycle %0d: irq_o %b, expected %b", cycle, irq_o, expect_irq);
      errors++;
    end
    if (regs.ack !== expect_ack || (expect_ack && (regs.rdata !== expect_rdata ||
        regs.error !== 1'b0))) begin
      $display("FAIL cycle %0d: ack %b error %b rdata %h, expected ack %b rdata %h", cycle,
               regs.ack, regs.error, regs.rdata, expect_ack, expect_rdata);
      errors++;
    end
  endtask

  // ===========================================================================
  // Bursts
  // ===========================================================================

  // Every event of a burst must take its lane's slot or count as a drop.
  int burst_at;
  int burst_kind;
  int burst_first;
  int burst_count;
  int burst_drops;
  int burst_total;
  int burst_whole;
  bit burst_due;

  task automatic burst_check(int first, int count);
    burst_due   = 1'b1;
    burst_first = first;
    burst_count = count;
  endtask

  logic [NumLanes-1:0] take_seen;
  logic [NumLanes-1:0] drop_seen;
  bit                  burst_seen;

  always @(posedge clk) begin
    take_seen  <= u_dut.take;
    drop_seen  <= u_dut.drop;
    burst_seen <= burst_due && rst_n;
    burst_due  <= 1'b0;
  end

  task automatic burst_result();
    int taken;
    int dropped;
    taken   = 0;
    dropped = 0;
    for (int lane = burst_first; lane < burst_first + burst_count; lane++) begin
      taken += int'(take_seen[lane]);
      dropped += int'(drop_seen[lane]);
    end
    if (taken + dropped != burst_count) begin
      $display("FAIL cycle %0d: burst of %0d events on lanes %0d up gave %0d slots and %0d drops",
               cycle, burst_count, burst_first, taken, dropped);
      errors++;
    end
    burst_total++;
    burst_whole += int'(taken == burst_count);
  endtask

  // ===========================================================================
  // Stimulus and model step
  // ===========================================================================

  initial begin
    int                          storm;
    bit                          burst_now;
    logic                        full;
    logic                        empty;
    logic                        pop;
    logic    [     NumLanes-1:0] pending;
    logic    [NumErrSources-1:0] source_event;
    int                          grant;
    int                          word;
    logic    [              7:0] offset;
    int                          drop_count;
    logic    [    IrqCauses-1:0] irq_status;
    logic                        clear_halted;
    logic                        clear_done;
    logic                        drops_clear;
    logic    [   RegDataWidth:0] drops_sum;
    logic    [    IrqCauses-1:0] enable_before;
    logic    [NumErrSources-1:0] sticky_clear;
    record_t                     head;
    record_t                     entry;

    checking        = 1'b0;
    burst_at        = 100;
    burst_kind      = 0;
    burst_drops     = 0;
    burst_total     = 0;
    burst_whole     = 0;
    pop_percent     = 50;
    request_percent = 50;
    drop_cover      = 0;
    full_cover      = 0;
    both_cover      = 0;
    full_pop_cover  = 0;
    full_take_cover = 0;
    pop_cover       = 0;
    contend_cover   = 0;
    irq_cover       = 0;
    refill_cover    = 0;
    link_cover      = 0;
    wrap_cover      = 0;
    event_valid     = '0;
    now             = '0;
    run.busy        = '0;
    run.halted      = '0;
    run.done        = '0;
    run.stopped     = '0;
    regs.valid      = 1'b0;
    regs.write      = 1'b0;
    regs.addr       = '0;
    regs.wdata      = '0;
    regs.wstrb      = '1;
    for (int lane = 0; lane < NumLanes; lane++) begin
      event_percent[lane] = 10;
      event_code[lane]    = ERR_NONE;
      event_detail[lane]  = '0;
    end
    reset_model();

    forever begin
      @(negedge clk);
      if (checking) begin
        check_outputs();
      end
      if (burst_seen) begin
        burst_result();
      end

      // Reset, with the time base restarted anywhere, near the wrap included
      rst_n = !(cycle < ResetCycles || $urandom_range(999999) < ResetPerMillion);
      if (!rst_n) begin
        now = time_t'({$urandom, $urandom} >> 16);
        if ($urandom_range(1) != 0) begin
          now = time_t'('1) - time_t'($urandom_range(5000));
        end
      end else begin
        now = now + 1'b1;
      end

      // Phase rates
      if (cycle % PhaseCycles == 0) begin
        pop_percent     = $urandom_range(0, 100);
        request_percent = $urandom_range(10, 100);
        storm           = $urandom_range(2);
        for (int lane = 0; lane < NumLanes; lane++) begin
          event_percent[lane] = $urandom_range(0, 2);
          if (storm == 2 && $urandom_range(3) == 0) begin
            event_percent[lane] = $urandom_range(0, 60);
          end
        end
        if (storm == 1) begin
          event_percent[$urandom_range(NumLanes-1)] = $urandom_range(10, 40);
        end
      end

      // Events
      for (int lane = 0; lane < NumLanes; lane++) begin
        event_valid[lane]  = rst_n && ($urandom_range(99) < event_percent[lane]);
        event_code[lane]   = err_code_e'($urandom_range(255));
        event_detail[lane] = ErrDetailWidth'($urandom);
      end

      // Bursts on the lanes of one source: the eight RDO lanes of the
      // measurement unit, the four trigger lanes or the seven link lanes in
      // one cycle
      burst_now = burst_at == cycle;
      if (burst_now) begin
        case (burst_kind)
          0: begin
            burst_first = LaneMeas;
            burst_count = NumChannels;
          end
          1: begin
            burst_first = LaneTrigger;
            burst_count = NumTriggers;
          end
          default: begin
            burst_first = LaneLink;
            burst_count = NumLinkLanes;
          end
        endcase
        for (int lane = burst_first; lane < burst_first + burst_count; lane++) begin
          event_valid[lane] = rst_n;
        end
        burst_check(burst_first, burst_count);
      end

      if (burst_now) begin
        burst_at   = cycle + $urandom_range(200, 600);
        burst_kind = (burst_kind + 1) % 3;
      end

      // Channel states
      if ($urandom_range(99) < 2) begin
        run.halted = run.halted ^ NumChannels'(1 << $urandom_range(NumChannels - 1));
      end
      if ($urandom_range(99) < 2) begin
        run.done = run.done ^ NumChannels'(1 << $urandom_range(NumChannels - 1));
      end

      // Register request, mostly log reads
      regs.valid = rst_n && ($urandom_range(99) < request_percent);
      word       = $urandom_range(0, Words + 1);
      if ($urandom_range(99) < pop_percent) begin
        word = int'(RegLogInfo[7:2]);
      end
      regs.write = 1'($urandom_range(3) == 0);
      if (word > Words - 1) begin
        regs.addr = Window | 16'(4 * $urandom_range(Words, 63));
      end else begin
        regs.addr = Window | 16'(4 * word) | 16'($urandom_range(3));
      end
      regs.wdata = $urandom;

      if (!rst_n) begin
        reset_model();
        checking = 1'b1;
        continue;
      end

      // Log state before this cycle's pop and push
      full  = log_queue.size() == LogDepth;
      empty = log_queue.size() == 0;
      if (full) begin
        full_cover++;
      end

      // Register response
      expect_ack    = 1'b0;
      expect_rdata  = '0;
      pop           = 1'b0;
      drops_clear   = 1'b0;
      sticky_clear  = '0;
      clear_halted  = 1'b0;
      clear_done    = 1'b0;
      irq_status    = {3'b000, done_cause, halted_cause, !empty};
      enable_before = irq_enable;
      if (!empty) begin
        head = log_queue[0];
      end
      if (regs.valid) begin
        offset = {regs.addr[7:2], 2'b00};
        expect_ack = offset inside {RegLogStatus, RegLogTimeLo, RegLogTimeHi, RegLogInfo,
                                    RegLogDrops, RegLogSticky, RegIrqStatus, RegIrqEnable};
        if (!regs.write) begin
          case (offset)
            RegLogStatus: expect_rdata = RegDataWidth'(log_queue.size());
            RegLogTimeLo: expect_rdata = empty ? '0 : head.stamp[31:0];
            RegLogTimeHi: expect_rdata = empty ? '0 : RegDataWidth'(head.stamp[47:32]);
            RegLogInfo: begin
              expect_rdata = empty ? '0 : info_word(head);
              pop          = !empty;
            end
            RegLogDrops:  expect_rdata = drops;
            RegLogSticky: expect_rdata = RegDataWidth'(sticky);
            RegIrqStatus: expect_rdata = RegDataWidth'(irq_status);
            RegIrqEnable: expect_rdata = RegDataWidth'(irq_enable);
            default:      expect_rdata = '0;
          endcase
        end else begin
          case (offset)
            RegLogDrops:  drops_clear = 1'b1;
            RegLogSticky: sticky_clear = regs.wdata[NumErrSources-1:0];
            RegIrqStatus: begin
              clear_halted = regs.wdata[1];
              clear_done   = regs.wdata[2];
            end
            RegIrqEnable: irq_enable = regs.wdata[IrqCauses-1:0];
            default:      ;
          endcase
        end
      end

      // Arbiter, which fills a full log in the cycle of a pop
      for (int lane = 0; lane < NumLanes; lane++) begin
        pending[lane] = occupied[lane];
      end
      grant = -1;
      if (!full || pop) begin
        for (int step = 1; step <= NumLanes; step++) begin
          if (grant < 0 && pending[(last_grant+step)%NumLanes]) begin
            grant = (last_grant + step) % NumLanes;
          end
        end
      end
      if ($countones(pending) > 1) begin
        contend_cover++;
      end

      // Log FIFO
      if (pop) begin
        void'(log_queue.pop_front());
        pop_cover++;
      end
      if (grant >= 0) begin
        if (event_valid[grant]) begin
          refill_cover++;
        end
        log_queue.push_back(slot[grant]);
        occupied[grant] = 1'b0;
        link_cover += int'(grant >= LaneLink);
        wrap_cover += int'(last_grant >= LaneLink && grant < last_grant);
        last_grant = grant;
        if (pop) begin
          both_cover++;
        end
        if (full) begin
          full_pop_cover++;
          full_take_cover += int'(event_valid[grant]);
        end
      end

      // Slots and drops
      drop_count   = 0;
      source_event = '0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (event_valid[lane]) begin
          source_event[lane_source(lane)] = 1'b1;
          if (occupied[lane]) begin
            drop_count++;
          end else begin
            entry.stamp    = now - 1'b1;
            entry.source   = lane_source(lane);
            entry.code     = event_code[lane];
            entry.detail   = event_detail[lane];
            slot[lane]     = entry;
            occupied[lane] = 1'b1;
          end
        end
      end
      burst_drops += burst_now ? drop_count : 0;
      drop_cover += drop_count;
      drops_sum    = (drops_clear ? '0 : {1'b0, drops}) + (RegDataWidth + 1)'(drop_last);
      drops        = drops_sum[RegDataWidth] ? DropsMax : drops_sum[RegDataWidth-1:0];
      drop_last    = drop_count;
      sticky       = (sticky & ~sticky_clear) | source_event;

      // Interrupt
      expect_irq   = |(irq_status & enable_before);
      halted_cause = (halted_cause && !clear_halted) || |(run.halted & ~halted_last);
      done_cause   = (done_cause && !clear_done) || |(run.done & ~done_last);
      if (|(run.halted & ~halted_last) || |(run.done & ~done_last)) begin
        irq_cover++;
      end
      halted_last = run.halted;
      done_last   = run.done;
    end
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  initial begin
    cycle  = 0;
    errors = 0;
    rst_n  = 1'b0;

    wait (cycle == Cycles + 2);

    $display("drops %0d, full cycles %0d, pops %0d, pop with push %0d, contention %0d", drop_cover,
             full_cover, pop_cover, both_cover, contend_cover);
    $display("slot refilled while draining %0d, interrupt causes %0d", refill_cover, irq_cover);
    $display("records moved into a full log beside a pop %0d, their lanes refilled %0d",
             full_pop_cover, full_take_cover);
    $display("link records %0d, wraps from a link lane %0d", link_cover, wrap_cover);
    $display("bursts %0d, all recorded %0d, events counted as drops %0d", burst_total, burst_whole,
             burst_drops);
    if (drop_cover < MinCover || full_cover < MinCover || pop_cover < MinCover ||
        both_cover < MinCover || contend_cover < MinCover || irq_cover < MinCover ||
        refill_cover < MinCover || burst_total < MinCover || burst_whole < MinCover ||
        link_cover < MinCover || wrap_cover < MinCover || full_pop_cover < MinCover ||
        full_take_cover < MinCover) begin
      $display("FAIL kq_errlog_tb: coverage below %0d", MinCover);
      errors++;
    end

    if (errors == 0) begin
      $display("PASS kq_errlog_tb (%0d cycles)", cycle);
      $finish;
    end else begin
      $display("FAIL kq_errlog_tb: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
