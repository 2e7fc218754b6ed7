// =============================================================================
// kq_sync2_tb.sv : latency and reset test of kq_sync2
// =============================================================================

module kq_sync2_tb;

  localparam int Width = 4;
  localparam int Cycles = 50000;
  localparam int WatchdogCycles = Cycles + 100;
  localparam int ResetPerMille = 5;
  localparam int Stages = 2;
  localparam int MinRises = 1000;

  logic             clk;
  logic             rst_n;
  logic [Width-1:0] async_i;
  logic [Width-1:0] sync_o;
  int               cycle;
  int               errors;

  logic [Width-1:0] stages       [Stages];
  bit               checking;
  int               rises;
  int               hold_percent;

  kq_sync2 #(
      .Width(Width)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .async_i(async_i),
      .sync_o (sync_o)
  );

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle < 2) begin
      rst_n <= 1'b0;
    end else if (cycle < Cycles) begin
      rst_n <= ($urandom_range(999) >= ResetPerMille);
    end else begin
      rst_n <= 1'b1;
    end

    if (cycle > WatchdogCycles) begin
      $display("FAIL kq_sync2_tb: watchdog expired at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // ===========================================================================
  // Reference pipeline
  // ===========================================================================

  // The input is drawn on the falling edge, so it is sampled without a race.
  initial begin
    checking     = 1'b0;
    rises        = 0;
    hold_percent = 50;
    async_i      = '0;

    forever begin
      @(negedge clk);
      if (checking && sync_o != stages[Stages-1]) begin
        $display("FAIL cycle %0d: sync_o %b, expected %b", cycle, sync_o, stages[Stages-1]);
        errors++;
      end

      if (cycle % 256 == 0) begin
        hold_percent = $urandom_range(0, 95);
      end
      if ($urandom_range(99) >= hold_percent) begin
        async_i = Width'($urandom);
      end

      if (!rst_n) begin
        for (int stage = 0; stage < Stages; stage++) begin
          stages[stage] = '0;
        end
        checking = 1'b1;
      end else begin
        if (stages[Stages-1] == '0 && stages[Stages-2] != '0) begin
          rises++;
        end
        for (int stage = Stages - 1; stage > 0; stage--) begin
          stages[stage] = stages[stage-1];
        end
        stages[0] = async_i;
      end
    end
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  initial begin
    cycle  = 0;
    errors = 0;
    rst_n  = 1'b0;

    wait (cycle == Cycles + 4);

    if (rises < MinRises) begin
      $display("FAIL kq_sync2_tb: only %0d rising outputs", rises);
      errors++;
    end

    if (errors == 0) begin
      $display("PASS kq_sync2_tb (%0d cycles)", cycle);
      $finish;
    end else begin
      $display("FAIL kq_sync2_tb: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
