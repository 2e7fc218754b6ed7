// =============================================================================
// kq_ro_end_tb.sv : window ended by a readout reset or a cut
// =============================================================================

module kq_ro_end_tb;
  import kq_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int DriveDelay = 1;
  localparam int ResetCycles = 4;
  localparam int StartCycle = 20;
  localparam int WindowCycles = 12;
  localparam int OpenCycle = StartCycle + MinRoDelay;
  localparam int LastCycle = OpenCycle + WindowCycles - 1;
  localparam int ResultDelay = LResult - LDeliver;
  localparam int RunCycles = LastCycle + ResultDelay + 8;
  localparam int CommandLead = 2;
  localparam logic [ResultBitWidth-1:0] ResultBit = 5'd3;
  localparam logic [TagWidth-1:0] WindowTag = 4'd9;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  kq_window_if window_bus ();
  kq_result_if result ();
  kq_reg_if regs ();
  kq_err_if err ();
  kq_mem_if weights ();

  // The open flag and the input status are not part of this check.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                       window_open;
  logic                                       in_reset;
  logic [     WindowWidth:0]                  capture_index;
  logic [ResultBitWidth-1:0]                  capture_bit;
  logic [      TagWidth-1:0]                  capture_tag;
  logic [      AdcLanes-1:0][SampleWidth-1:0] capture_samples;
  logic                                       capture_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       capture_valid;
  logic [      AdcLanes-1:0][SampleWidth-1:0] adc_data;

  kq_ro_demod #(
      .InputIndex(0)
  ) u_demod (
      .clk            (clk),
      .rst_n          (rst_n),
      .adc_data       (adc_data),
      .adc_oor        (1'b0),
      .nco_clear      (1'b0),
      .window         (window_bus),
      .result         (result),
      .weights        (weights),
      .regs           (regs),
      .err            (err),
      .window_open    (window_open),
      .in_reset       (in_reset),
      .capture_valid  (capture_valid),
      .capture_last   (capture_last),
      .capture_index  (capture_index),
      .capture_bit    (capture_bit),
      .capture_tag    (capture_tag),
      .capture_samples(capture_samples)
  );

  assign weights.valid = 1'b0;
  assign weights.write = 1'b0;
  assign weights.rmw   = 1'b0;
  assign weights.line  = '0;
  assign weights.wdata = '0;

  // Small non-zero samples, never at full scale
  assign adc_data[0]   = SampleWidth'(cycle % 97 + 1);
  assign adc_data[1]   = SampleWidth'(-(cycle % 89) - 1);

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  logic reset_command;

  assign window_bus.result_bit = ResultBit;
  assign window_bus.disc_set   = '0;
  assign window_bus.window     = WindowWidth'(WindowCycles);
  assign window_bus.tag        = WindowTag;
  assign window_bus.committed  = 1'b0;
  assign regs.valid        = reset_command;
  assign regs.write        = reset_command;
  assign regs.addr         = {8'h00, RegRoCmd};
  assign regs.wdata        = 32'h1;
  assign regs.wstrb        = '1;

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  // ===========================================================================
  // One trial, ended in cycle E by a readout reset or a cut
  // ===========================================================================

  typedef struct {
    int last_sample;
    int samples;
    int result_cycle;
    bit result_invalid;
    bit sums_zero;
    int cut_events;
  } seen_t;

  task automatic trial(input bit by_cut, input int end_cycle, output seen_t seen);
    seen = '{last_sample: -1, samples: 0, result_cycle: -1, result_invalid: 1'b0,
             sums_zero: 1'b0, cut_events: 0};

    @(posedge clk);
    #DriveDelay;
    rst_n         = 1'b0;
    window_bus.start  = 1'b0;
    window_bus.cut    = 1'b0;
    reset_command = 1'b0;
    cycle         = 0;
    repeat (ResetCycles) @(posedge clk);
    #DriveDelay;
    rst_n = 1'b1;

    // The command reaches the input in C+1 and ends the window in C+3. The
    // cut from the measurement unit ends it one cycle after it is seen.
    for (cycle = 0; cycle < RunCycles; cycle++) begin
      window_bus.start  = cycle == StartCycle;
      reset_command = !by_cut && cycle == end_cycle - CommandLead;
      window_bus.cut    = by_cut && cycle == end_cycle - 1;
      @(negedge clk);
      if (capture_valid) begin
        seen.samples += AdcLanes;
        seen.last_sample = cycle - 1;
      end
      if (result.valid) begin
        seen.result_cycle   = cycle;
        seen.result_invalid = result.invalid;
        seen.sums_zero      = result.sum_i == '0 && result.sum_q == '0;
      end
      if (err.valid && err.code == ERR_RDO_CUT) begin
        seen.cut_events++;
      end
      @(posedge clk);
      #DriveDelay;
    end
  endtask

  function automatic void check(input bit by_cut, input int end_cycle, input seen_t seen);
    string what;
    bit    ended;
    int    last;

    what  = by_cut ? "cut" : "readout reset";
    ended = end_cycle <= LastCycle;
    last  = ended ? end_cycle : LastCycle;

    if (seen.result_cycle != last + ResultDelay || seen.result_invalid != ended) begin
      $error("%s in %0d: result in %0d invalid %0d, expected %0d invalid %0d", what, end_cycle,
             seen.result_cycle, seen.result_invalid, last + ResultDelay, ended);
      errors++;
    end
    if (last < OpenCycle) begin
      if (seen.samples != 0 || !seen.sums_zero) begin
        $error("%s in %0d: %0d samples, sums zero %0d, expected none", what, end_cycle,
               seen.samples, seen.sums_zero);
        errors++;
      end
    end else if (seen.last_sample != last ||
                 seen.samples != AdcLanes * (last - OpenCycle + 1)) begin
      $error("%s in %0d: %0d samples up to ADC cycle %0d, expected up to %0d", what, end_cycle,
             seen.samples, seen.last_sample, last);
      errors++;
    end
    if (seen.cut_events != int'(ended)) begin
      $error("%s in %0d: %0d RDO_CUT events", what, end_cycle, seen.cut_events);
      errors++;
    end
  endfunction

  initial begin
    seen_t seen;

    rst_n         = 1'b0;
    window_bus.start  = 1'b0;
    window_bus.cut    = 1'b0;
    reset_command = 1'b0;
    errors        = 0;

    for (int by_cut = 0; by_cut < 2; by_cut++) begin
      for (int end_cycle = StartCycle + 1; end_cycle <= LastCycle + 2; end_cycle++) begin
        trial(by_cut != 0, end_cycle, seen);
        check(by_cut != 0, end_cycle, seen);
      end
    end

    if (errors != 0) begin
      $display("FAIL readout_end: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS readout_end: window ends from S + 1 to W + 2");
    $finish;
  end

endmodule
