// =============================================================================
// kq_errlog.sv : error event slots, log FIFO and interrupt
// =============================================================================

module kq_errlog
  import kq_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  time_t            now,
           kq_err_if.log     sources          [NumErrSources],
           kq_reg_if.slave   regs,
           kq_run_if.monitor run,
    input  logic             capture_threshold,
    input  logic             capture_overflow,
    input  logic             capture_error,
    output logic             irq_o
);

  localparam int SourceWidth = $clog2(NumErrSources);
  localparam int LogDepth = 16;
  localparam int LogCountWidth = $clog2(LogDepth + 1);
  localparam int DropsWidth = RegDataWidth;
  localparam int DropsAddWidth = $clog2(NumErrSources + 1);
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

  typedef struct packed {
    time_t                     stamp;
    logic [SourceWidth-1:0]    source;
    err_code_e                 code;
    logic [ErrDetailWidth-1:0] detail;
  } record_t;

  typedef struct packed {
    time_t                     stamp;
    err_code_e                 code;
    logic [ErrDetailWidth-1:0] detail;
  } slot_t;

  // ===========================================================================
  // Source events
  // ===========================================================================

  source_mask_t                      event_valid;
  err_code_e                         event_code  [NumErrSources];
  logic         [ErrDetailWidth-1:0] event_detail[NumErrSources];
  time_t                             event_time;

  for (genvar s = 0; s < NumErrSources; s++) begin : g_source
    assign event_valid[s]  = sources[s].valid;
    assign event_code[s]   = sources[s].code;
    assign event_detail[s] = sources[s].detail;
  end

  // Sources report one cycle after the event.
  assign event_time = now - 1'b1;

  // ===========================================================================
  // Pending slots
  // ===========================================================================

  source_mask_t occupied;
  source_mask_t grant;
  source_mask_t take;
  source_mask_t drop;
  slot_t        slot     [NumErrSources];

  // A slot that drains in this cycle takes a new event at once.
  assign take = event_valid & (~occupied | grant);
  assign drop = event_valid & occupied & ~grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied <= '0;
    end else begin
      occupied <= take | (occupied & ~grant);
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NumErrSources; s++) begin
      if (take[s]) begin
        slot[s] <= '{stamp: event_time, code: event_code[s], detail: event_detail[s]};
      end
    end
  end

  // ===========================================================================
  // Round-robin drain
  // ===========================================================================

  logic                           log_full;
  logic         [SourceWidth-1:0] last_grant;
  logic         [SourceWidth-1:0] grant_index;
  source_mask_t                   request;
  source_mask_t                   after_last;
  source_mask_t                   request_after;
  source_mask_t                   pick_from;

  assign request = log_full ? '0 : occupied;

  always_comb begin
    for (int s = 0; s < NumErrSources; s++) begin
      after_last[s] = s > int'(last_grant);
    end
  end

  // Lowest request above the last grant, else the lowest request
  assign request_after = request & after_last;
  assign pick_from     = (request_after != '0) ? request_after : request;
  assign grant         = pick_from & (~pick_from + 1'b1);

  always_comb begin
    grant_index = '0;
    for (int s = 0; s < NumErrSources; s++) begin
      if (grant[s]) begin
        grant_index = SourceWidth'(s);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_grant <= SourceWidth'(NumErrSources - 1);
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

  assign log_push = grant != '0;
  assign log_push_data = '{
          stamp: slot[grant_index].stamp,
          source: grant_index,
          code: slot[grant_index].code,
          detail: slot[grant_index].detail
      };

  kq_fifo #(
      .Width($bits(record_t)),
      .Depth(LogDepth)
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

  source_mask_t                     drop_last;
  logic         [DropsAddWidth-1:0] drop_add;
  logic         [   DropsWidth-1:0] drops;
  logic         [   DropsWidth-1:0] drops_base;
  logic         [     DropsWidth:0] drops_sum;
  source_mask_t                     sticky;
  logic                             drops_clear;
  source_mask_t                     sticky_clear;

  // The drops are counted one cycle after they happen to keep the population
  // count out of the arbiter path.
  always_comb begin
    drop_add = '0;
    for (int s = 0; s < NumErrSources; s++) begin
      drop_add += DropsAddWidth'(drop_last[s]);
    end
  end

  assign drops_base = drops_clear ? '0 : drops;
  assign drops_sum  = drops_base + (DropsWidth + 1)'(drop_add);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_last <= '0;
      drops     <= '0;
      sticky    <= '0;
    end else begin
      drop_last <= drop;
      drops     <= drops_sum[DropsWidth] ? '1 : drops_sum[DropsWidth-1:0];
      sticky    <= (sticky & ~sticky_clear) | event_valid;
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

  assign word          = regs.addr[7:2];
  assign read_request  = regs.valid && !regs.write;
  assign write_request = regs.valid && regs.write;

  assign log_pop       = read_request && word == WordInfo && !log_empty;
  assign drops_clear   = write_request && word == WordDrops;
  assign sticky_clear  = (write_request && word == WordSticky) ? regs.wdata[NumErrSources-1:0] : '0;
  assign irq_clear     = (write_request && word == WordIrqStatus) ? regs.wdata[IrqCauses-1:0] : '0;
  assign enable_write  = write_request && word == WordIrqEnable;

  // An empty log reads as zero.
  always_comb begin
    head_time_lo = '0;
    head_time_hi = '0;
    head_info    = '0;
    if (!log_empty) begin
      head_time_lo            = log_head.stamp[RegDataWidth-1:0];
      head_time_hi            = log_head.stamp[TimeWidth-1:RegDataWidth];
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
