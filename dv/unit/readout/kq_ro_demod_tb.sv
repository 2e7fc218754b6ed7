// =============================================================================
// kq_ro_demod_tb.sv : stimulus player and port recorder for kq_ro_demod
// =============================================================================

module kq_ro_demod_tb #(
    parameter int Input = 1
);
  import kq_pkg::*;

  localparam int TailCycles = 16;
  localparam int HalfPeriod = 5;
  localparam int DriveDelay = 1;

  logic                                       clk;
  logic                                       rst_n;
  logic [      AdcLanes-1:0][SampleWidth-1:0] adc_data;
  logic                                       adc_oor;
  logic                                       nco_clear;
  logic                                       window_open;
  logic                                       in_reset;

  // The capture hooks are checked by the capture bench.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                       capture_valid;
  logic                                       capture_last;
  logic [     WindowWidth:0]                  capture_index;
  logic [ResultBitWidth-1:0]                  capture_bit;
  logic [      TagWidth-1:0]                  capture_tag;
  logic [      AdcLanes-1:0][SampleWidth-1:0] capture_samples;
  /* verilator lint_on UNUSEDSIGNAL */

  kq_window_if window_bus ();
  kq_result_if result_bus ();
  kq_mem_if weight_bus ();
  kq_reg_if reg_bus ();
  kq_err_if err_bus ();

  kq_ro_demod #(
      .InputIndex(Input)
  ) u_demod (
      .clk            (clk),
      .rst_n          (rst_n),
      .adc_data       (adc_data),
      .adc_oor        (adc_oor),
      .nco_clear      (nco_clear),
      .window         (window_bus),
      .result         (result_bus),
      .weights        (weight_bus),
      .regs           (reg_bus),
      .err            (err_bus),
      .window_open    (window_open),
      .in_reset       (in_reset),
      .capture_valid  (capture_valid),
      .capture_last   (capture_last),
      .capture_index  (capture_index),
      .capture_bit    (capture_bit),
      .capture_tag    (capture_tag),
      .capture_samples(capture_samples)
  );

  // ===========================================================================
  // Clock
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  // ===========================================================================
  // Recorder
  // ===========================================================================

  // Status is written only when it changes, events in every cycle they occur.
  logic [4:0] status_last;

  function automatic logic [4:0] status_now();
    return {in_reset, window_open, window_bus.in_reset, window_bus.update_mode, u_demod.u_schedule.busy_next};
  endfunction

  function automatic void record(input int trace, input int cycle);
    if (cycle == 0 || status_now() != status_last) begin
      $fwrite(trace, "s %0d %h\n", cycle, status_now());
      status_last = status_now();
    end
    if (result_bus.valid) begin
      $fwrite(trace, "r %0d %0d %0d %0d %0d %0d %0d\n", cycle, result_bus.result_bit,
              result_bus.value, result_bus.invalid, result_bus.tag, result_bus.sum_i,
              result_bus.sum_q);
    end
    if (reg_bus.ack) begin
      $fwrite(trace, "k %0d %0d %0d %h\n", cycle, reg_bus.error, reg_bus.error_code, reg_bus.rdata);
    end
    if (weight_bus.rsp_valid) begin
      $fwrite(trace, "m %0d %0d %0d %h\n", cycle, weight_bus.rsp_error, weight_bus.rsp_reset,
              weight_bus.rsp_rdata);
    end
    if (err_bus.valid) begin
      $fwrite(trace, "e %0d %0d %0d\n", cycle, err_bus.code, err_bus.detail);
    end
  endfunction

  // ===========================================================================
  // Player
  // ===========================================================================

  // Each cycle of the stimulus is a line "c rst_n adc0 adc1 oor clear",
  // preceded by its events: "s bit set window tag" (window start),
  // "r write addr wdata" (register request) and "m write rmw line wdata"
  // (weight memory request). Every field is hexadecimal.
  initial begin
    string                        stim_path;
    string                        trace_path;
    int                           stim;
    int                           trace;
    int                           fields;
    int                           cycle;
    byte                          kind;
    logic                         done;

    logic                         next_rst_n;
    logic  [     SampleWidth-1:0] next_adc0;
    logic  [     SampleWidth-1:0] next_adc1;
    logic                         next_oor;
    logic                         next_clear;
    logic                         next_start;
    logic  [  ResultBitWidth-1:0] next_bit;
    logic  [    DiscSetWidth-1:0] next_set;
    logic  [     WindowWidth-1:0] next_window;
    logic  [        TagWidth-1:0] next_tag;
    logic                         next_reg;
    logic                         next_reg_write;
    logic  [    RegAddrWidth-1:0] next_reg_addr;
    logic  [    RegDataWidth-1:0] next_reg_wdata;
    logic                         next_mem;
    logic                         next_mem_write;
    logic                         next_mem_rmw;
    logic  [MemLineAddrWidth-1:0] next_mem_line;
    logic  [       LineWidth-1:0] next_mem_wdata;

    rst_n                 = 1'b0;
    adc_data              = '0;
    adc_oor               = 1'b0;
    nco_clear             = 1'b0;
    window_bus.start      = 1'b0;
    window_bus.result_bit = '0;
    window_bus.disc_set   = '0;
    window_bus.window     = '0;
    window_bus.tag        = '0;
    window_bus.cut        = 1'b0;
    window_bus.committed  = 1'b0;
    reg_bus.valid         = 1'b0;
    reg_bus.write         = 1'b0;
    reg_bus.addr          = '0;
    reg_bus.wdata         = '0;
    reg_bus.wstrb         = '1;
    weight_bus.valid      = 1'b0;
    weight_bus.write      = 1'b0;
    weight_bus.rmw        = 1'b0;
    weight_bus.line       = '0;
    weight_bus.wdata      = '0;
    status_last           = '0;

    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("trace=%s", trace_path)) begin
      $fatal(1, "kq_ro_demod_tb: +stim= and +trace= are required");
    end
    stim  = $fopen(stim_path, "r");
    trace = $fopen(trace_path, "w");
    if (stim == 0 || trace == 0) begin
      $fatal(1, "kq_ro_demod_tb: cannot open %s or %s", stim_path, trace_path);
    end

    cycle = 0;
    done  = 1'b0;
    while (!done) begin

      // Events of the next cycle
      next_start = 1'b0;
      next_reg   = 1'b0;
      next_mem   = 1'b0;
      forever begin
        fields = $fscanf(stim, " %c", kind);
        if (fields != 1) begin
          done = 1'b1;
          break;
        end
        if (kind == "s") begin
          next_start = 1'b1;
          fields = $fscanf(stim, "%h %h %h %h", next_bit, next_set, next_window, next_tag);
          if (fields != 4) $fatal(1, "kq_ro_demod_tb: bad start at cycle %0d", cycle);
        end else if (kind == "r") begin
          next_reg = 1'b1;
          fields   = $fscanf(stim, "%h %h %h", next_reg_write, next_reg_addr, next_reg_wdata);
          if (fields != 3) $fatal(1, "kq_ro_demod_tb: bad register request at cycle %0d", cycle);
        end else if (kind == "m") begin
          next_mem = 1'b1;
          fields = $fscanf(stim, "%h %h %h %h", next_mem_write, next_mem_rmw, next_mem_line,
                           next_mem_wdata);
          if (fields != 4) $fatal(1, "kq_ro_demod_tb: bad memory request at cycle %0d", cycle);
        end else if (kind == "c") begin
          fields = $fscanf(stim, "%h %h %h %h %h", next_rst_n, next_adc0, next_adc1, next_oor,
                           next_clear);
          if (fields != 5) $fatal(1, "kq_ro_demod_tb: bad cycle line at cycle %0d", cycle);
          break;
        end else begin
          $fatal(1, "kq_ro_demod_tb: unknown stimulus line '%c' at cycle %0d", kind, cycle);
        end
      end
      if (done) break;

      // Drive just after the edge that starts the cycle
      @(posedge clk);
      #DriveDelay;
      rst_n                 = next_rst_n;
      adc_data[0]           = next_adc0;
      adc_data[1]           = next_adc1;
      adc_oor               = next_oor;
      nco_clear             = next_clear;
      window_bus.start      = next_start;
      window_bus.result_bit = next_start ? next_bit : '0;
      window_bus.disc_set   = next_start ? next_set : '0;
      window_bus.window     = next_start ? next_window : '0;
      window_bus.tag        = next_start ? next_tag : '0;
      reg_bus.valid         = next_reg;
      reg_bus.write         = next_reg && next_reg_write;
      reg_bus.addr          = next_reg ? next_reg_addr : '0;
      reg_bus.wdata         = next_reg ? next_reg_wdata : '0;
      weight_bus.valid      = next_mem;
      weight_bus.write      = next_mem && next_mem_write;
      weight_bus.rmw        = next_mem && next_mem_rmw;
      weight_bus.line       = next_mem ? next_mem_line : '0;
      weight_bus.wdata      = next_mem ? next_mem_wdata : '0;

      // Sample in the middle of the cycle
      @(negedge clk);
      record(trace, cycle);
      cycle++;
    end

    // Idle tail so that the last results come out
    @(posedge clk);
    #DriveDelay;
    window_bus.start = 1'b0;
    reg_bus.valid    = 1'b0;
    weight_bus.valid = 1'b0;
    nco_clear        = 1'b0;
    adc_oor          = 1'b0;
    repeat (TailCycles) begin
      @(negedge clk);
      record(trace, cycle);
      cycle++;
      @(posedge clk);
    end
    $fwrite(trace, "x %0d\n", cycle);
    $fclose(stim);
    $fclose(trace);
    $finish;
  end

endmodule
