// =============================================================================
// kq_update_lock_tb.sv : host-update entry against a committed RDO
// =============================================================================

module kq_update_lock_tb;
  import kq_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int DriveDelay = 1;
  localparam int ResetCycles = 4;
  localparam int StartCycle = 20;
  localparam int WindowCycles = 2;
  localparam int LastCycle = StartCycle + MinRoDelay + WindowCycles - 1;
  localparam int RunCycles = LastCycle + LResult + 8;
  localparam int FirstOffset = -6;
  localparam int LastOffset = LastCycle - StartCycle + 2;
  localparam int Channel = 0;
  localparam int Input = 0;
  localparam logic [ResultBitWidth-1:0] ResultBit = 5'd7;
  localparam logic [RegDataWidth-1:0] ModeUpdate = 32'h2;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  kq_reg_if meas_regs ();
  kq_reg_if ro_regs ();
  kq_rdo_if rdo[NumChannels] ();
  kq_window_if windows[NumInputs] ();
  kq_result_if results[NumInputs] ();
  kq_outcome_if outcome ();
  kq_err_if meas_err[NumChannels+NumInputs] ();
  kq_err_if ro_err ();
  kq_mem_if weights ();

  // ===========================================================================
  // Measurement unit and readout input 0
  // ===========================================================================

  kq_meas u_meas (
      .clk    (clk),
      .rst_n  (rst_n),
      .regs   (meas_regs),
      .rdo    (rdo),
      .windows(windows),
      .results(results),
      .outcome(outcome),
      .err    (meas_err)
  );

  // The capture hooks and the open flag are not part of this check.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                       window_open;
  logic                                       in_reset;
  logic                                       capture_valid;
  logic                                       capture_last;
  logic [     WindowWidth:0]                  capture_index;
  logic [ResultBitWidth-1:0]                  capture_bit;
  logic [      TagWidth-1:0]                  capture_tag;
  logic [      AdcLanes-1:0][SampleWidth-1:0] capture_samples;
  /* verilator lint_on UNUSEDSIGNAL */

  kq_ro_demod #(
      .InputIndex(Input)
  ) u_demod (
      .clk            (clk),
      .rst_n          (rst_n),
      .adc_data       ('0),
      .adc_oor        (1'b0),
      .nco_clear      (1'b0),
      .window         (windows[Input]),
      .result         (results[Input]),
      .weights        (weights),
      .regs           (ro_regs),
      .err            (ro_err),
      .window_open    (window_open),
      .in_reset       (in_reset),
      .capture_valid  (capture_valid),
      .capture_last   (capture_last),
      .capture_index  (capture_index),
      .capture_bit    (capture_bit),
      .capture_tag    (capture_tag),
      .capture_samples(capture_samples)
  );

  // idle second input
  assign windows[1].busy_ahead  = 1'b0;
  assign windows[1].update_mode = 1'b0;
  assign windows[1].in_reset    = 1'b0;
  assign results[1].valid       = 1'b0;
  assign results[1].result_bit  = '0;
  assign results[1].value       = 1'b0;
  assign results[1].invalid     = 1'b0;
  assign results[1].tag         = '0;
  assign results[1].sum_i       = '0;
  assign results[1].sum_q       = '0;

  assign weights.valid          = 1'b0;
  assign weights.write          = 1'b0;
  assign weights.rmw            = 1'b0;
  assign weights.line           = '0;
  assign weights.wdata          = '0;

  assign meas_regs.valid        = 1'b0;
  assign meas_regs.write        = 1'b0;
  assign meas_regs.addr         = '0;
  assign meas_regs.wdata        = '0;
  assign meas_regs.wstrb        = '0;

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  logic announce;
  logic mode_write;

  for (genvar c = 0; c < NumChannels; c++) begin : g_channel
    assign rdo[c].announce   = (c == Channel) && announce;
    assign rdo[c].input_sel  = 1'(Input);
    assign rdo[c].result_bit = ResultBit;
    assign rdo[c].disc_set   = '0;
    assign rdo[c].window     = WindowWidth'(WindowCycles);
    assign rdo[c].cut        = 1'b0;
  end

  assign ro_regs.valid = mode_write;
  assign ro_regs.write = mode_write;
  assign ro_regs.addr  = {8'h00, RegRoMode};
  assign ro_regs.wdata = ModeUpdate;
  assign ro_regs.wstrb = '1;

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  // ===========================================================================
  // One trial: the MODE write reaches its register in cycle S + offset
  // ===========================================================================

  typedef struct {
    bit        write_refused;
    err_code_e write_code;
    bit        rejected;
    err_code_e reject_code;
    bit        started;
    bit        result_seen;
    bit        result_invalid;
    int        readout_events;
  } seen_t;

  task automatic trial(input int offset, output seen_t seen);
    seen = '{
        write_refused: 1'b0,
        write_code: ERR_NONE,
        rejected: 1'b0,
        reject_code: ERR_NONE,
        started: 1'b0,
        result_seen: 1'b0,
        result_invalid: 1'b0,
        readout_events: 0
    };

    @(posedge clk);
    #DriveDelay;
    rst_n      = 1'b0;
    announce   = 1'b0;
    mode_write = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #DriveDelay;
    rst_n = 1'b1;

    for (cycle = 0; cycle < RunCycles; cycle++) begin
      announce   = cycle == StartCycle - LAnn;
      mode_write = cycle == StartCycle + offset;
      @(negedge clk);
      if (ro_regs.ack && cycle == StartCycle + offset + 1) begin
        seen.write_refused = ro_regs.error;
        seen.write_code    = ro_regs.error_code;
      end
      if (meas_err[Channel].valid) begin
        seen.rejected    = 1'b1;
        seen.reject_code = meas_err[Channel].code;
      end
      if (windows[Input].start) begin
        seen.started = 1'b1;
      end
      if (results[Input].valid) begin
        seen.result_seen    = 1'b1;
        seen.result_invalid = results[Input].invalid;
      end
      if (ro_err.valid) begin
        seen.readout_events++;
      end
      @(posedge clk);
      #DriveDelay;
    end
  endtask

  // ===========================================================================
  // Edge cycles
  // ===========================================================================

  // The lock is judged in the cycle the write reaches the register. From S-2
  // the arbitration has taken the RDO, so the entry is refused up to W. A
  // write in S-3 is taken and the RDO meets the mode in S-2 and is rejected.
  function automatic void check(input int offset, input seen_t seen);
    bit expect_refused;
    bit expect_rejected;

    expect_refused  = offset >= -2 && offset <= LastCycle - StartCycle;
    expect_rejected = offset <= -3;

    if (seen.write_refused != expect_refused ||
        (expect_refused && seen.write_code != ERR_REG_LOCKED)) begin
      $error("offset %0d: MODE write refused %0d code %s, expected refused %0d", offset,
             seen.write_refused, seen.write_code.name(), expect_refused);
      errors++;
    end
    if (seen.rejected != expect_rejected ||
        (expect_rejected && seen.reject_code != ERR_RDO_UPDATE_MODE)) begin
      $error("offset %0d: RDO rejected %0d code %s, expected rejected %0d", offset, seen.rejected,
             seen.reject_code.name(), expect_rejected);
      errors++;
    end
    if (seen.started == expect_rejected || seen.result_seen == expect_rejected) begin
      $error("offset %0d: window started %0d result %0d, expected %0d", offset, seen.started,
             seen.result_seen, !expect_rejected);
      errors++;
    end
    if (seen.result_seen && seen.result_invalid) begin
      $error("offset %0d: the RDO ran but its result is invalid", offset);
      errors++;
    end
    if (seen.readout_events != 0) begin
      $error("offset %0d: %0d readout events", offset, seen.readout_events);
      errors++;
    end
  endfunction

  initial begin
    seen_t seen;

    rst_n      = 1'b0;
    announce   = 1'b0;
    mode_write = 1'b0;
    errors     = 0;

    for (int offset = FirstOffset; offset <= LastOffset; offset++) begin
      trial(offset, seen);
      check(offset, seen);
      $display("offset %0d: write refused %0d, RDO rejected %0d, result %0d invalid %0d", offset,
               seen.write_refused, seen.rejected, seen.result_seen, seen.result_invalid);
    end

    if (errors != 0) begin
      $display("FAIL meas_update_lock: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS meas_update_lock: offsets %0d to %0d from the start cycle", FirstOffset,
             LastOffset);
    $finish;
  end

endmodule
