// =============================================================================
// kq_trigger_tb.sv : filter, link source and register test of kq_trigger
// =============================================================================

module kq_trigger_tb;
  import kq_pkg::*;

  localparam int Cycles = 200000;
  localparam int WatchdogCycles = Cycles + 100;
  localparam int ResetCycles = 4;
  localparam int ResetPerMillion = 20;
  localparam int RequestPercent = 12;
  localparam int PhaseCycles = 2048;
  localparam int MinCover = 20;
  localparam int WidthBits = 8;
  localparam int Words = 2 * NumTriggers + 3;
  localparam int WordSource = int'(RegTrigSource[7:2]);
  localparam int WordBroken = int'(RegTrigBroken[7:2]);

  localparam logic [15:0] Window = RegTriggerBase;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  localparam int MinAllCover = 10;

  logic [NumTriggers-1:0] trig_i;
  logic [NumTriggers-1:0] waiting[NumChannels];
  logic [NumTriggers-1:0] edge_seen[NumChannels];
  logic [NumTriggers-1:0] broken_seen[NumChannels];

  kq_reg_if regs ();
  kq_trig_if trigs[NumChannels] ();
  kq_err_if err[NumTriggers] ();
  kq_link_trig_if link ();

  logic      [   NumTriggers-1:0] lane_valid;
  err_code_e                      lane_code  [NumTriggers];
  logic      [ErrDetailWidth-1:0] lane_detail[NumTriggers];

  for (genvar n = 0; n < NumTriggers; n++) begin : g_lane
    assign lane_valid[n]  = err[n].valid;
    assign lane_code[n]   = err[n].code;
    assign lane_detail[n] = err[n].detail;
  end

  kq_trigger u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .trig_i(trig_i),
      .regs  (regs),
      .trigs (trigs),
      .link  (link),
      .err   (err)
  );

  for (genvar c = 0; c < NumChannels; c++) begin : g_channel
    assign trigs[c].waiting = waiting[c];
    assign edge_seen[c]     = trigs[c].edge_seen;
    assign broken_seen[c]   = trigs[c].broken;
  end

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
      $display("FAIL kq_trigger_tb: watchdog expired at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // ===========================================================================
  // Reference model
  // ===========================================================================

  logic [ NumTriggers-1:0] sync_first;
  logic [ NumTriggers-1:0] level;
  logic [ NumTriggers-1:0] level_last;
  logic [ NumTriggers-1:0] filtered;
  int                      stable            [NumTriggers];
  logic [   WidthBits-1:0] width             [NumTriggers];
  logic [RegDataWidth-1:0] glitch_count      [NumTriggers];

  logic [ NumTriggers-1:0] expect_edge;
  logic [ NumTriggers-1:0] source;
  logic [ NumTriggers-1:0] source_last;
  logic [ NumTriggers-1:0] broken;
  logic [ NumTriggers-1:0] pin_edge;
  logic [ NumTriggers-1:0] expect_pin_edge;
  logic [ NumTriggers-1:0] expect_err;
  logic                    expect_ack;
  logic                    expect_error;
  logic [RegDataWidth-1:0] expect_rdata;
  bit                      checking;

  // stimulus and coverage
  int                      hold              [NumTriggers];
  int                      glitch_cover      [          2];
  int                      flip_cover        [          2];
  int                      lock_cover;
  int                      clear_cover;
  int                      multi_cover;
  int                      all_cover;
  int                      source_lock_cover;
  int                      fire_cover;
  int                      pin_link_cover;
  int                      mark_cover;
  int                      mark_clear_cover;
  int                      link_percent;
  int                      request_percent;
  int                      waiting_percent;

  function automatic int effective_width(logic [WidthBits-1:0] value);
    return (value == '0) ? 1 : int'(value);
  endfunction

  // Hold lengths around the filter width
  function automatic int draw_hold(logic [WidthBits-1:0] value);
    int w;
    int choice;
    w      = effective_width(value);
    choice = $urandom_range(99);
    if (choice < 30 && w > 1) return w - 1;
    if (choice < 60) return w;
    if (choice < 70) return w + 1;
    if (choice < 80) return 1;
    return $urandom_range(1, 3 * w);
  endfunction

  // Mostly narrow filters, some zero and some near the top
  function automatic logic [WidthBits-1:0] draw_width();
    int choice;
    choice = $urandom_range(99);
    if (choice < 10) return '0;
    if (choice < 75) return WidthBits'($urandom_range(1, 8));
    if (choice < 92) return WidthBits'($urandom_range(9, 40));
    return WidthBits'($urandom_range(200, 255));
  endfunction

  task automatic reset_model();
    sync_first      = '0;
    level           = '0;
    level_last      = '0;
    filtered        = '0;
    expect_edge     = '0;
    source          = '0;
    source_last     = '0;
    broken          = '0;
    pin_edge        = '0;
    expect_pin_edge = '0;
    expect_err      = '0;
    expect_ack      = 1'b0;
    expect_error    = 1'b0;
    expect_rdata    = '0;
    for (int n = 0; n < NumTriggers; n++) begin
      stable[n]       = 0;
      width[n]        = WidthBits'(1);
      glitch_count[n] = '0;
    end
  endtask

  task automatic check_outputs();
    for (int c = 0; c < NumChannels; c++) begin
      if (edge_seen[c] !== expect_edge) begin
        $display("FAIL cycle %0d: channel %0d edge_seen %b, expected %b", cycle, c, edge_seen[c],
                 expect_edge);
        errors++;
      end
    end
    for (int c = 0; c < NumChannels; c++) begin
      if (broken_seen[c] !== broken) begin
        $display("FAIL cycle %0d: channel %0d broken %b, expected %b", cycle, c, broken_seen[c],
                 broken);
        errors++;
      end
    end
    if (link.pin_edge !== expect_pin_edge) begin
      $display("FAIL cycle %0d: pin edge to the link %b, expected %b", cycle, link.pin_edge,
               expect_pin_edge);
      errors++;
    end
    for (int n = 0; n < NumTriggers; n++) begin
      if (lane_valid[n] !== expect_err[n] || (expect_err[n] &&
          (lane_detail[n] !== ErrDetailWidth'(n) || lane_code[n] !== ERR_TRIGGER_GLITCH))) begin
        $display("FAIL cycle %0d: lane %0d valid %b code %h detail %0d, expected valid %b", cycle,
                 n, lane_valid[n], lane_code[n], lane_detail[n], expect_err[n]);
        errors++;
      end
    end
    if (regs.ack !== expect_ack || (expect_ack && (regs.error !== expect_error ||
        regs.rdata !== expect_rdata ||
        regs.error_code !== (expect_error ? ERR_REG_LOCKED : ERR_NONE)))) begin
      $display("FAIL cycle %0d: ack %b error %b rdata %h, expected ack %b error %b rdata %h",
               cycle, regs.ack, regs.error, regs.rdata, expect_ack, expect_error, expect_rdata);
      errors++;
    end
  endtask

  // ===========================================================================
  // Stimulus and model step
  // ===========================================================================

  // Inputs are drawn on the falling edge, after the outputs of the cycle are
  // compared, and the model then steps to the next cycle.
  initial begin
    logic [NumTriggers-1:0] waiting_any;
    logic [NumTriggers-1:0] flip;
    logic [NumTriggers-1:0] glitch;
    logic [NumTriggers-1:0] clear;
    logic [NumTriggers-1:0] broken_clear;
    logic [NumTriggers-1:0] source_next;
    logic [  WidthBits-1:0] width_next   [NumTriggers];
    logic [            7:0] offset;
    int                     word;
    int                     run_before;
    logic                   settled;

    checking          = 1'b0;
    request_percent   = RequestPercent;
    waiting_percent   = 2;
    lock_cover        = 0;
    clear_cover       = 0;
    multi_cover       = 0;
    all_cover         = 0;
    source_lock_cover = 0;
    fire_cover        = 0;
    pin_link_cover    = 0;
    mark_cover        = 0;
    mark_clear_cover  = 0;
    link_percent      = 5;
    link.fire         = '0;
    link.mark_broken  = 1'b0;
    glitch_cover      = '{0, 0};
    flip_cover        = '{0, 0};
    trig_i            = '0;
    regs.valid        = 1'b0;
    regs.write        = 1'b0;
    regs.addr         = '0;
    regs.wdata        = '0;
    regs.wstrb        = '1;
    for (int n = 0; n < NumTriggers; n++) begin
      hold[n] = 1;
    end
    for (int c = 0; c < NumChannels; c++) begin
      waiting[c] = '0;
    end
    reset_model();

    forever begin
      @(negedge clk);
      if (checking) begin
        check_outputs();
      end

      // Reset
      rst_n = !(cycle < ResetCycles || $urandom_range(999999) < ResetPerMillion);

      // Phase rates
      if (cycle % PhaseCycles == 0) begin
        request_percent = $urandom_range(2, 2 * RequestPercent);
        waiting_percent = $urandom_range(0, 4);
        link_percent    = $urandom_range(0, 10);
      end

      // Link events, the fire as seen in the next cycle
      link.fire        = ($urandom_range(99) < link_percent) ? NumTriggers'($urandom) : '0;
      link.mark_broken = $urandom_range(99) < link_percent / 2;

      // Trigger lines
      for (int n = 0; n < NumTriggers; n++) begin
        hold[n]--;
        if (hold[n] <= 0) begin
          trig_i[n] = !trig_i[n];
          hold[n]   = draw_hold(width[n]);
        end
      end

      // Now and then a one-cycle pulse on all four lines together, from a
      // settled state with every filter wider than one cycle
      settled = trig_i == filtered && sync_first == filtered && level == filtered;
      for (int n = 0; n < NumTriggers; n++) begin
        settled &= effective_width(width[n]) > 1 && hold[n] > 1;
      end
      if (settled && $urandom_range(15) == 0) begin
        for (int n = 0; n < NumTriggers; n++) begin
          trig_i[n] = !trig_i[n];
          hold[n]   = 1;
        end
      end

      // Waiting channels, sparse
      for (int c = 0; c < NumChannels; c++) begin
        if ($urandom_range(999) < waiting_percent) begin
          waiting[c] = NumTriggers'($urandom & $urandom & $urandom);
        end
      end
      waiting_any = '0;
      for (int c = 0; c < NumChannels; c++) begin
        waiting_any |= waiting[c];
      end

      // Register request
      regs.valid = rst_n && ($urandom_range(99) < request_percent);
      regs.write = 1'($urandom_range(1));
      word       = $urandom_range(0, Words + 3);
      offset     = (word < Words) ? 8'(4 * word) : 8'(4 * $urandom_range(Words, 63));
      regs.addr  = Window | 16'(offset) | 16'($urandom_range(3));
      regs.wdata = $urandom;
      if (regs.write && word < NumTriggers) begin
        regs.wdata[WidthBits-1:0] = draw_width();
      end

      // Some BROKEN clears meet a mark in the same cycle.
      if (rst_n && link.mark_broken && $urandom_range(3) == 0) begin
        regs.valid = 1'b1;
        regs.write = 1'b1;
        regs.addr  = Window | 16'(RegTrigBroken);
      end

      if (!rst_n) begin
        reset_model();
        checking = 1'b1;
        continue;
      end

      // Filter
      flip   = '0;
      glitch = '0;
      for (int n = 0; n < NumTriggers; n++) begin
        run_before = stable[n];
        stable[n]  = (level[n] == level_last[n]) ? stable[n] + 1 : 1;
        if (level[n] != filtered[n] && stable[n] >= effective_width(width[n])) begin
          flip[n] = 1'b1;
          if (stable[n] == effective_width(width[n])) begin
            flip_cover[level[n]]++;
          end
        end
        if (level[n] == filtered[n] && level[n] != level_last[n]) begin
          glitch[n] = 1'b1;
          if (effective_width(width[n]) > 1 && run_before == effective_width(width[n]) - 1) begin
            glitch_cover[!level[n]]++;
          end
        end
      end

      // Register response, from the state of this cycle
      expect_ack   = 1'b0;
      expect_error = 1'b0;
      expect_rdata = '0;
      clear        = '0;
      broken_clear = '0;
      source_next  = source;
      for (int n = 0; n < NumTriggers; n++) begin
        width_next[n] = width[n];
      end
      if (regs.valid) begin
        word = int'(regs.addr[7:2]);
        if (word < Words) begin
          expect_ack = 1'b1;
        end
        if (word < NumTriggers) begin
          if (regs.write) begin
            if (waiting_any[word]) begin
              expect_error = 1'b1;
              lock_cover++;
            end else begin
              width_next[word] = regs.wdata[WidthBits-1:0];
            end
          end else begin
            expect_rdata = RegDataWidth'(width[word]);
          end
        end else if (word < 2 * NumTriggers) begin
          if (regs.write) begin
            clear[word-NumTriggers] = 1'b1;
            clear_cover++;
          end else begin
            expect_rdata = glitch_count[word-NumTriggers];
          end
        end else if (word == 2 * NumTriggers && !regs.write) begin
          expect_rdata = RegDataWidth'(filtered);
        end else if (word == WordSource) begin
          if (!regs.write) begin
            expect_rdata = RegDataWidth'(source);
          end else if (((regs.wdata[NumTriggers-1:0] ^ source) & waiting_any) != '0) begin
            expect_error = 1'b1;
            source_lock_cover++;
          end else begin
            source_next = regs.wdata[NumTriggers-1:0];
          end
        end else if (word == WordBroken) begin
          if (!regs.write) begin
            expect_rdata = RegDataWidth'(broken);
          end else begin
            broken_clear = regs.wdata[NumTriggers-1:0];
          end
        end
      end

      // Link source and broken marks
      if (link.mark_broken && source_last != '0) begin
        mark_cover++;
        if ((broken_clear & source_last) != '0) begin
          mark_clear_cover++;
        end
      end
      broken          = (broken & ~broken_clear) | (link.mark_broken ? source_last : '0);
      expect_pin_edge = pin_edge & source;
      pin_link_cover += $countones(expect_pin_edge);
      source_last = source;
      source      = source_next;

      // Counters and outputs of the next cycle
      for (int n = 0; n < NumTriggers; n++) begin
        if (clear[n]) begin
          glitch_count[n] = RegDataWidth'(glitch[n]);
        end else if (glitch[n] && glitch_count[n] != '1) begin
          glitch_count[n]++;
        end
        if (flip[n]) begin
          filtered[n] = level[n];
        end
        width[n] = width_next[n];
      end
      pin_edge    = flip & level;
      expect_edge = (pin_edge & ~source) | (link.fire & source);
      fire_cover += $countones(link.fire & source);
      expect_err = glitch;
      if ($countones(glitch) > 1) begin
        multi_cover++;
      end
      if (glitch == '1) begin
        all_cover++;
      end
      level_last = level;
      level      = sync_first;
      sync_first = trig_i;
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

    $display("glitches of W-1: %0d low, %0d high; flips after W: %0d low, %0d high",
             glitch_cover[0], glitch_cover[1], flip_cover[0], flip_cover[1]);
    $display("locked writes: %0d, counter clears: %0d, glitches together: %0d, all four: %0d",
             lock_cover, clear_cover, multi_cover, all_cover);
    $display(
        "source locks: %0d, link edges: %0d, pin edges to the link: %0d, marks: %0d, %0d with a clear",
        source_lock_cover, fire_cover, pin_link_cover, mark_cover, mark_clear_cover);
    if (glitch_cover[0] < MinCover || glitch_cover[1] < MinCover ||
        source_lock_cover < MinCover || fire_cover < MinCover || pin_link_cover < MinCover ||
        mark_cover < MinCover || mark_clear_cover < MinAllCover ||
        flip_cover[0] < MinCover || flip_cover[1] < MinCover ||
        lock_cover < MinCover || clear_cover < MinCover ||
        multi_cover < MinCover || all_cover < MinAllCover) begin
      $display("FAIL kq_trigger_tb: coverage below %0d", MinCover);
      errors++;
    end

    if (errors == 0) begin
      $display("PASS kq_trigger_tb (%0d cycles)", cycle);
      $finish;
    end else begin
      $display("FAIL kq_trigger_tb: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
