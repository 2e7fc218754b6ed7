// =============================================================================
// kq_nco_tb.sv : control word player and phasor recorder for kq_nco
// =============================================================================

module kq_nco_tb;
  import kq_pkg::*;

  localparam int StimFields = 15;
  localparam int TailCycles = 8;

  logic  clk;
  logic  rst_n;
  ctrl_t word;

  kq_ctrl_if ctrl_bus ();
  kq_outcome_if outcome_bus ();
  kq_iq_if #(.Width(SincosWidth)) phasor_bus ();

  assign ctrl_bus.ctrl             = word;

  // nothing delivered, every rule off
  assign outcome_bus.value         = '0;
  assign outcome_bus.valid         = '0;
  assign outcome_bus.invalid       = '0;
  assign outcome_bus.pending       = '0;
  assign outcome_bus.default_value = '0;
  assign outcome_bus.delivered     = '0;

  kq_nco u_nco (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctrl         (ctrl_bus),
      .outcome      (outcome_bus),
      .rule_enable  ('0),
      .rule_polarity('0),
      .rule_bit     ('0),
      .rule_step    ('0),
      .phasor       (phasor_bus)
  );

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

  // Line n of the trace holds the phasor during the cycle in which control
  // word n of the stimulus is presented.
  function automatic void record(input int trace);
    for (int lane = 0; lane < Lanes; lane++) begin
      $fwrite(trace, " %0d %0d", $signed(phasor_bus.i[lane]), $signed(phasor_bus.q[lane]));
    end
    $fwrite(trace, "\n");
  endfunction

  initial begin
    string                     stim_path;
    string                     trace_path;
    int                        stim;
    int                        trace;
    int                        fields;
    int                        count;
    logic                      reset_level;
    logic                      active;
    logic                      start;
    logic                      run_start;
    logic                      frames_clear;
    logic                      on;
    logic   [FrameIdWidth-1:0] frame;
    logic   [    AmpWidth-1:0] amp;
    logic                      freq_upd;
    logic   [   FreqWidth-1:0] freq;
    logic                      phase_upd;
    logic                      phase_add;
    phase_t                    phase;
    logic                      env_restart;

    rst_n            = 1'b0;
    word             = '0;
    word.env.flat    = 1'b1;
    word.env.length  = EnvLenWidth'(1);
    word.env.stretch = StretchWidth'(1);
    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("trace=%s", trace_path)) begin
      $fatal(1, "kq_nco_tb: +stim= and +trace= are required");
    end
    stim  = $fopen(stim_path, "r");
    trace = $fopen(trace_path, "w");
    if (stim == 0 || trace == 0) begin
      $fatal(1, "kq_nco_tb: cannot open %s or %s", stim_path, trace_path);
    end

    forever begin
      fields = $fscanf(
          stim,
          "%d %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          count,
          reset_level,
          active,
          start,
          run_start,
          frames_clear,
          on,
          frame,
          amp,
          freq_upd,
          freq,
          phase_upd,
          phase_add,
          phase,
          env_restart
      );
      if (fields <= 0) begin
        break;
      end
      if (fields != StimFields || count < 1) begin
        $fatal(1, "kq_nco_tb: bad stimulus line (%0d fields)", fields);
      end

      // A repeated line holds its fields but drops the one-cycle flags
      for (int step = 0; step < count; step++) begin
        @(negedge clk);
        record(trace);
        rst_n             = reset_level;
        word.active       = active;
        word.start        = start && step == 0;
        word.run_start    = run_start && step == 0;
        word.frames_clear = frames_clear && step == 0;
        word.on           = on;
        word.frame        = frame;
        word.amp          = amp;
        word.freq_upd     = freq_upd && step == 0;
        word.freq         = freq;
        word.phase_upd    = phase_upd && step == 0;
        word.phase_add    = phase_add;
        word.phase        = phase;
        word.env_restart  = env_restart && step == 0;
      end
    end

    repeat (TailCycles) begin
      @(negedge clk);
      record(trace);
    end
    $fclose(stim);
    $fclose(trace);
    $finish;
  end

endmodule
