// =============================================================================
// kq_errlog.sv : error event slots, log FIFO and interrupt
// =============================================================================

module kq_errlog
  import kq_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  time_t            now,
           kq_err_if.log     channels         [            NumChannels],
           kq_err_if.log     timebase,
           kq_err_if.log     triggers         [            NumTriggers],
           kq_err_if.log     host_reg,
           kq_err_if.log     host_mem,
           kq_err_if.log     readout          [              NumInputs],
           kq_err_if.log     meas             [NumChannels + NumInputs],
           kq_err_if.log     capture,
           kq_err_if.log     link             [           NumLinkLanes],
           kq_reg_if.slave   regs,
           kq_run_if.monitor run,
    input  logic             capture_threshold,
    input  logic             capture_overflow,
    input  logic             capture_error,
    output logic             irq_o
);

  // ===========================================================================
  // Lanes
  // ===========================================================================

  localparam int NumMeasLanes = NumChannels + NumInputs;
  localparam int LaneChannel = 0;
  localparam int LaneTimebase = LaneChannel + NumChannels;
  localparam int LaneTrigger = LaneTimebase + 1;
  localparam int LaneHostReg = LaneTrigger + NumTriggers;
  localparam int LaneHostMem = LaneHostReg + 1;
  localparam int LaneReadout = LaneHostMem + 1;
  localparam int LaneMeas = LaneReadout + NumInputs;
  localparam int LaneCapture = LaneMeas + NumMeasLanes;
  localparam int LaneLink = LaneCapture + 1;
  localparam int NumLanes = LaneLink + NumLinkLanes;

  localparam int SourceWidth = $clog2(NumErrSources);
  localparam int LaneWidth = $clog2(NumLanes);
  localparam int LogDepth = 16;
  localparam int LogCountWidth = $clog2(LogDepth + 1);
  localparam int DropsWidth = RegDataWidth;
  localparam int DropsAddWidth = $clog2(NumLanes + 1);
  localparam int IrqCauses = 6;
  localparam int TimeHiWidth = TimeWidth - RegDataWidth;

  localparam logic [5:0] WordStatus = RegLogStatus[7:2];
  localparam logic [5:0] WordTimeLo = RegLogTimeLo[7:2];
  localparam logic [5:0] WordTimeHi = RegLogTimeHi[7:2];
  localparam logic [5:0] WordInfo = RegLogInfo[7:2];
  localparam logic [5:0] WordDrops = RegLogDrops[7:2];
  localparam logic [5:0] WordSticky = RegLogSticky[7:2];
  localparam logic [5:0] WordIrqStatus = RegIrqStatus[7:2];
  localparam logic [5:0] WordIrqEnable = RegIrqEnable[7:2];

  localparam int InfoValidBit = 31;

  // interrupt causes
  localparam int IrqLog = 0;
  localparam int IrqHalted = 1;
  localparam int IrqDone = 2;
  localparam int IrqCaptureThreshold = 3;
  localparam int IrqCaptureOverflow = 4;
  localparam int IrqCaptureError = 5;

  typedef logic [NumErrSources-1:0] source_mask_t;
  typedef logic [NumLanes-1:0] lane_mask_t;
  typedef logic [SourceWidth-1:0] source_t;

  typedef struct packed {
    time_t                     stamp;
    source_t                   source;
    err_code_e                 code;
    logic [ErrDetailWidth-1:0] detail;
  } record_t;

  typedef struct packed {
    err_code_e                 code;
    logic [ErrDetailWidth-1:0] detail;
  } slot_t;

  function automatic source_t lane_source(int lane);
    if (lane < LaneTimebase) return source_t'(int'(SRC_CH0) + lane - LaneChannel);
    if (lane < LaneTrigger) return SRC_TIMEBASE;
    if (lane < LaneHostReg) return SRC_TRIGGER;
    if (lane < LaneHostMem) return SRC_HOST_REG;
    if (lane < LaneReadout) return SRC_HOST_MEM;
    if (lane < LaneMeas) return source_t'(int'(SRC_RO0) + lane - LaneReadout);
    if (lane < LaneCapture) return SRC_MEAS;
    if (lane < LaneLink) return SRC_CAPTURE;
    return SRC_LINK;
  endfunction

  // ===========================================================================
  // Lane events
  // ===========================================================================

  lane_mask_t                      event_valid;
  err_code_e                       event_code  [NumLanes];
  logic       [ErrDetailWidth-1:0] event_detail[NumLanes];

  for (genvar c = 0; c < NumChannels; c++) begin : g_channel
    assign event_valid[LaneChannel+c]  = channels[c].valid;
    assign event_code[LaneChannel+c]   = channels[c].code;
    assign event_detail[LaneChannel+c] = channels[c].detail;
  end

  for (genvar n = 0; n < NumTriggers; n++) begin : g_trigger
    assign event_valid[LaneTrigger+n]  = triggers[n].valid;
    assign event_code[LaneTrigger+n]   = triggers[n].code;
    assign event_detail[LaneTrigger+n] = triggers[n].detail;
  end

  for (genvar i = 0; i < NumInputs; i++) begin : g_readout
    assign event_valid[LaneReadout+i]  = readout[i].valid;
    assign event_code[LaneReadout+i]   = readout[i].code;
    assign event_detail[LaneReadout+i] = readout[i].detail;
  end

  for (genvar m = 0; m < NumMeasLanes; m++) begin : g_meas
    assign event_valid[LaneMeas+m]  = meas[m].valid;
    assign event_code[LaneMeas+m]   = meas[m].code;
    assign event_detail[LaneMeas+m] = meas[m].detail;
  end

  for (genvar k = 0; k < NumLinkLanes; k++) begin : g_link
    assign event_valid[LaneLink+k]  = link[k].valid;
    assign event_code[LaneLink+k]   = link[k].code;
    assign event_detail[LaneLink+k] = link[k].detail;
  end

  assign event_valid[LaneTimebase]  = timebase.valid;
  assign event_code[LaneTimebase]   = timebase.code;
  assign event_detail[LaneTimebase] = timebase.detail;
  assign event_valid[LaneHostReg]   = host_reg.valid;
  assign event_code[LaneHostReg]    = host_reg.code;
  assign event_detail[LaneHostReg]  = host_reg.detail;
  assign event_valid[LaneHostMem]   = host_mem.valid;
  assign event_code[LaneHostMem]    = host_mem.code;
  assign event_detail[LaneHostMem]  = host_mem.detail;
  assign event_valid[LaneCapture]   = capture.valid;
  assign event_code[LaneCapture]    = capture.code;
  assign event_detail[LaneCapture]  = capture.detail;

  // ===========================================================================
  // Pending slots
  // ===========================================================================

  lane_mask_t occupied;
  lane_mask_t grant;
  lane_mask_t take;
  lane_mask_t drop;
  lane_mask_t took;
  slot_t      slot        [NumLanes];
  time_t      slot_stamp  [NumLanes];
  time_t      report_time;

  // A slot that drains in this cycle takes a new event at once.
  assign take = event_valid & (~occupied | grant);
  assign drop = event_valid & occupied & ~grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied <= '0;
      took     <= '0;
    end else begin
      occupied <= take | (occupied & ~grant);
      took     <= take;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (take[lane]) begin
        slot[lane] <= '{code: event_code[lane], detail: event_detail[lane]};
      end
    end
  end

  // The time base is registered once and copied into a slot in the cycle
  // after its take, so the time base port and the arbiter decision reach 48
  // flops instead of a stamp per lane. A record moved in that cycle reads the
  // register. The slots and the log hold the time base of the report cycle,
  // and the cycle of the event is formed when the head is read.
  always_ff @(posedge clk) begin
    report_time <= now;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (took[lane]) begin
        slot_stamp[lane] <= report_time;
      end
    end
  end

  // ===========================================================================
  // Round-robin drain
  // ===========================================================================

  logic                       log_full;
  logic                       info_read;
  logic                       log_room;
  logic       [LaneWidth-1:0] last_grant;
  logic       [LaneWidth-1:0] grant_index;
  lane_mask_t                 after_last;
  lane_mask_t                 occupied_after;
  lane_mask_t                 pick_from;
  lane_mask_t                 winner;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      after_last[lane] = lane > int'(last_grant);
    end
  end

  // Lowest occupied lane above the last grant, else the lowest occupied lane
  assign occupied_after = occupied & after_last;
  assign pick_from      = (occupied_after != '0) ? occupied_after : occupied;
  assign winner         = pick_from & (~pick_from + 1'b1);

  // A LOG_INFO read frees the head of a full log for this cycle's record. The
  // room term gates the winner instead of the requests, so the register
  // decode runs beside the lane search and only meets it at the final AND.
  assign log_room       = !log_full || info_read;
  assign grant          = log_room ? winner : '0;

  always_comb begin
    grant_index = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (winner[lane]) begin
        grant_index = LaneWidth'(lane);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_grant <= LaneWidth'(NumLanes - 1);
    end else if (grant != '0) begin
      last_grant <= grant_index;
    end
  end

  // ===========================================================================
  // Log FIFO
  // ===========================================================================

  logic                        log_push;
  record_t                     log_push_data;
  logic                        log_pop;
  record_t                     log_head;
  logic                        log_empty;
  logic    [LogCountWidth-1:0] log_count;
  source_t                     grant_source;

  always_comb begin
    grant_source = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (winner[lane]) begin
        grant_source = lane_source(lane);
      end
    end
  end

  assign log_push = grant != '0;
  assign log_push_data = '{
          stamp: ((winner & took) != '0) ? report_time : slot_stamp[grant_index],
          source: grant_source,
          code: slot[grant_index].code,
          detail: slot[grant_index].detail
      };

  kq_fifo #(
      .Width      ($bits(record_t)),
      .Depth      (LogDepth),
      .WriteAlways(1'b1)
  ) u_log (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (log_push),
      .push_data(log_push_data),
      .full     (log_full),
      .pop      (log_pop),
      .pop_data (log_head),
      .empty    (log_empty),
      .count    (log_count)
  );

  // ===========================================================================
  // Drop counter and sticky flags
  // ===========================================================================

  lane_mask_t                       drop_last;
  source_mask_t                     source_event;
  logic         [DropsAddWidth-1:0] drop_add;
  logic         [   DropsWidth-1:0] drops;
  logic         [     DropsWidth:0] drops_sum;
  logic         [   DropsWidth-1:0] drops_next;
  source_mask_t                     sticky;
  logic                             drops_clear;
  source_mask_t                     sticky_clear;

  // The drops are counted one cycle after they happen to keep the population
  // count out of the arbiter path.
  always_comb begin
    drop_add = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      drop_add += DropsAddWidth'(drop_last[lane]);
    end
  end

  always_comb begin
    source_event = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      source_event[lane_source(lane)] |= event_valid[lane];
    end
  end

  assign drops_sum = drops + (DropsWidth + 1)'(drop_add);

  // A clear selects after the adder, so the register decode stays off the
  // carry chain. The drops of one cycle cannot saturate the counter.
  always_comb begin
    drops_next = drops_sum[DropsWidth] ? '1 : drops_sum[DropsWidth-1:0];
    if (drops_clear) begin
      drops_next = DropsWidth'(drop_add);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_last <= '0;
      drops     <= '0;
      sticky    <= '0;
    end else begin
      drop_last <= drop;
      drops     <= drops_next;
      sticky    <= (sticky & ~sticky_clear) | source_event;
    end
  end

  // ===========================================================================
  // Interrupt
  // ===========================================================================

  logic [NumChannels-1:0] halted_last;
  logic [NumChannels-1:0] done_last;
  logic                   halted_cause;
  logic                   done_cause;
  logic                   overflow_cause;
  logic                   error_cause;
  logic [  IrqCauses-1:0] irq_status;
  logic [  IrqCauses-1:0] irq_enable;
  logic [  IrqCauses-1:0] irq_clear;
  logic                   enable_write;

  always_comb begin
    irq_status                      = '0;
    irq_status[IrqLog]              = !log_empty;
    irq_status[IrqHalted]           = halted_cause;
    irq_status[IrqDone]             = done_cause;
    irq_status[IrqCaptureThreshold] = capture_threshold;
    irq_status[IrqCaptureOverflow]  = overflow_cause;
    irq_status[IrqCaptureError]     = error_cause;
  end

  // A new cause in the cycle of its clear stays set.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      halted_last    <= '0;
      done_last      <= '0;
      halted_cause   <= 1'b0;
      done_cause     <= 1'b0;
      overflow_cause <= 1'b0;
      error_cause    <= 1'b0;
      irq_enable     <= '0;
      irq_o          <= 1'b0;
    end else begin
      halted_last  <= run.halted;
      done_last    <= run.done;
      halted_cause <= (halted_cause && !irq_clear[IrqHalted]) || |(run.halted & ~halted_last);
      done_cause   <= (done_cause && !irq_clear[IrqDone]) || |(run.done & ~done_last);
      overflow_cause <= (overflow_cause && !irq_clear[IrqCaptureOverflow]) || capture_overflow;
      error_cause    <= (error_cause && !irq_clear[IrqCaptureError]) || capture_error;
      if (enable_write) begin
        irq_enable <= regs.wdata[IrqCauses-1:0];
      end
      irq_o <= |(irq_status & irq_enable);
    end
  end

  // ===========================================================================
  // Register bus
  // ===========================================================================

  logic [             5:0] word;
  logic                    read_request;
  logic                    write_request;
  logic                    decoded;
  logic [RegDataWidth-1:0] read_value;
  logic [RegDataWidth-1:0] head_time_lo;
  logic [ TimeHiWidth-1:0] head_time_hi;
  logic [RegDataWidth-1:0] head_info;
  time_t                   head_stamp;

  assign word          = regs.addr[7:2];
  assign read_request  = regs.valid && !regs.write;
  assign write_request = regs.valid && regs.write;

  assign info_read     = read_request && word == WordInfo;
  assign log_pop       = info_read && !log_empty;
  assign drops_clear   = write_request && word == WordDrops;
  assign sticky_clear  = (write_request && word == WordSticky) ? regs.wdata[NumErrSources-1:0] : '0;
  assign irq_clear     = (write_request && word == WordIrqStatus) ? regs.wdata[IrqCauses-1:0] : '0;
  assign enable_write  = write_request && word == WordIrqEnable;

  // Sources report one cycle after the event.
  assign head_stamp = log_head.stamp - 1'b1;

  // An empty log reads as zero.
  always_comb begin
    head_time_lo = '0;
    head_time_hi = '0;
    head_info    = '0;
    if (!log_empty) begin
      head_time_lo            = head_stamp[RegDataWidth-1:0];
      head_time_hi            = head_stamp[TimeWidth-1:RegDataWidth];
      head_info               = RegDataWidth'({log_head.source, log_head.code, log_head.detail});
      head_info[InfoValidBit] = 1'b1;
    end
  end

  always_comb begin
    decoded    = 1'b1;
    read_value = '0;
    case (word)
      WordStatus:    read_value = RegDataWidth'(log_count);
      WordTimeLo:    read_value = head_time_lo;
      WordTimeHi:    read_value = RegDataWidth'(head_time_hi);
      WordInfo:      read_value = head_info;
      WordDrops:     read_value = drops;
      WordSticky:    read_value = RegDataWidth'(sticky);
      WordIrqStatus: read_value = RegDataWidth'(irq_status);
      WordIrqEnable: read_value = RegDataWidth'(irq_enable);
      default:       decoded = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.ack   <= 1'b0;
      regs.rdata <= '0;
    end else begin
      regs.ack   <= regs.valid && decoded;
      regs.rdata <= read_request ? read_value : '0;
    end
  end

  assign regs.error      = 1'b0;
  assign regs.error_code = ERR_NONE;

endmodule
