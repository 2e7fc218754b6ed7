// =============================================================================
// kq_condchain_tb.sv : stream player and DAC recorder for kq_cond
// =============================================================================

module kq_condchain_tb;
  import kq_pkg::*;

  localparam int ClipCountWidth = $clog2(Lanes + 1);
  localparam int CoefWidth = 16;
  localparam int FirTaps = 16;
  localparam int IirDecayWidth = 22;
  localparam int IirGainWidth = 30;
  localparam int SlotWidth = IirGainWidth;
  localparam int IirSections = 2;

  // Coefficient numbers used by the stimulus file
  localparam int QmcBase = 0;
  localparam int OffsetBase = 4;
  localparam int FirIBase = 6;
  localparam int FirQBase = FirIBase + FirTaps;
  localparam int IirBase = FirQBase + FirTaps;
  localparam int IirPerSection = 2 * Lanes;
  localparam int CoefCount = IirBase + IirSections * IirPerSection;

  localparam int SampleFields = 4 + 2 * Lanes;

  logic                                                          clk;
  logic                                                          rst_n;
  logic                                                          dc_mode;
  logic [     SkewWidth-1:0]                                     skew;
  logic [     SlotWidth-1:0]                                     coef         [CoefCount];
  logic [     SlotWidth-1:0]                                     coef_next    [CoefCount];

  logic [               3:0][  CoefWidth-1:0]                    qmc_matrix;
  logic [               1:0][SampleWidth-1:0]                    qmc_offset;
  logic [       FirTaps-1:0][  CoefWidth-1:0]                    fir_taps_i;
  logic [       FirTaps-1:0][  CoefWidth-1:0]                    fir_taps_q;
  logic [   IirSections-1:0][      Lanes-1:0][IirDecayWidth-1:0] iir_d;
  logic [   IirSections-1:0][      Lanes-1:0][ IirGainWidth-1:0] iir_b;

  logic [         Lanes-1:0][SampleWidth-1:0]                    dac_i;
  logic [         Lanes-1:0][SampleWidth-1:0]                    dac_q;
  logic [ClipCountWidth-1:0]                                     clip_i_count;
  logic [ClipCountWidth-1:0]                                     clip_q_count;

  kq_iq_if #(.Width(SampleWidth)) stage9 ();

  kq_cond u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in          (stage9),
      .dc_mode     (dc_mode),
      .skew        (skew),
      .qmc_matrix  (qmc_matrix),
      .qmc_offset  (qmc_offset),
      .fir_taps_i  (fir_taps_i),
      .fir_taps_q  (fir_taps_q),
      .iir_d       (iir_d),
      .iir_b       (iir_b),
      .dac_i       (dac_i),
      .dac_q       (dac_q),
      .clip_i_count(clip_i_count),
      .clip_q_count(clip_q_count)
  );

  // ===========================================================================
  // Coefficient ports
  // ===========================================================================

  always_comb begin
    for (int index = 0; index < 4; index++) begin
      qmc_matrix[index] = coef[QmcBase+index][CoefWidth-1:0];
    end
    for (int index = 0; index < 2; index++) begin
      qmc_offset[index] = coef[OffsetBase+index][SampleWidth-1:0];
    end
    for (int tap = 0; tap < FirTaps; tap++) begin
      fir_taps_i[tap] = coef[FirIBase+tap][CoefWidth-1:0];
      fir_taps_q[tap] = coef[FirQBase+tap][CoefWidth-1:0];
    end
    for (int section = 0; section < IirSections; section++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        iir_d[section][lane] = coef[IirBase+section*IirPerSection+lane][IirDecayWidth-1:0];
        iir_b[section][lane] = coef[IirBase+section*IirPerSection+Lanes+lane];
      end
    end
  end

  // ===========================================================================
  // Clock
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ===========================================================================
  // Player and recorder
  // ===========================================================================

  // Trace line n holds the outputs during the cycle in which stimulus line n
  // is presented.
  function automatic void record(input int trace);
    for (int lane = 0; lane < Lanes; lane++) begin
      $fwrite(trace, "%h ", dac_i[lane]);
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      $fwrite(trace, "%h ", dac_q[lane]);
    end
    $fwrite(trace, "%h %h\n", clip_i_count, clip_q_count);
  endfunction

  initial begin
    string                   stim_path;
    string                   trace_path;
    string                   kind;
    int                      stim;
    int                      trace;
    int                      fields;
    int                      index;
    logic  [  SlotWidth-1:0] value;
    logic                    reset_level;
    logic                    zero;
    logic                    mode;
    logic  [  SkewWidth-1:0] delay;
    logic  [SampleWidth-1:0] sample      [2*Lanes];

    for (int number = 0; number < CoefCount; number++) begin
      coef_next[number] = '0;
    end
    coef_next[QmcBase]   = SlotWidth'(16'h4000);
    coef_next[QmcBase+3] = SlotWidth'(16'h4000);
    coef_next[FirIBase]  = SlotWidth'(16'h4000);
    coef_next[FirQBase]  = SlotWidth'(16'h4000);
    coef                 = coef_next;
    rst_n                = 1'b0;
    dc_mode              = 1'b0;
    skew                 = '0;
    stage9.i             = '0;
    stage9.q             = '0;
    stage9.zero          = 1'b1;
    stage9.clear         = 1'b1;

    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("trace=%s", trace_path)) begin
      $fatal(1, "kq_condchain_tb: +stim= and +trace= are required");
    end
    stim  = $fopen(stim_path, "r");
    trace = $fopen(trace_path, "w");
    if (stim == 0 || trace == 0) begin
      $fatal(1, "kq_condchain_tb: cannot open %s or %s", stim_path, trace_path);
    end

    forever begin
      fields = $fscanf(stim, "%s", kind);
      if (fields <= 0) begin
        break;
      end

      // Coefficient change, applied with the next sample line
      if (kind == "c") begin
        fields = $fscanf(stim, "%d %h\n", index, value);
        if (fields != 2 || index < 0 || index >= CoefCount) begin
          $fatal(1, "kq_condchain_tb: bad coefficient line");
        end
        coef_next[index] = value;
        continue;
      end

      if (kind != "s") begin
        $fatal(1, "kq_condchain_tb: unknown line kind %s", kind);
      end
      fields = $fscanf(
          stim,
          "%d %d %d %h %h %h %h %h %h %h %h %h\n",
          reset_level,
          zero,
          mode,
          delay,
          sample[0],
          sample[1],
          sample[2],
          sample[3],
          sample[4],
          sample[5],
          sample[6],
          sample[7]
      );
      if (fields != SampleFields) begin
        $fatal(1, "kq_condchain_tb: bad sample line (%0d fields)", fields);
      end

      @(negedge clk);
      record(trace);
      rst_n        = !reset_level;
      stage9.zero  = zero;
      stage9.clear = zero;
      dc_mode      = mode;
      skew         = delay;
      for (int lane = 0; lane < Lanes; lane++) begin
        stage9.i[lane] = sample[lane];
        stage9.q[lane] = sample[Lanes+lane];
      end
      coef = coef_next;
    end

    $fclose(stim);
    $fclose(trace);
    $finish;
  end

endmodule
