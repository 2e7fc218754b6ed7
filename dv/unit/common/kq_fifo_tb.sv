// =============================================================================
// kq_fifo_tb.sv : random push and pop test of kq_fifo
// =============================================================================

module kq_fifo_tb;

  localparam int Lanes = 7;
  localparam int LaneDepth[Lanes] = '{1, 2, 3, 5, 16, 1, 16};
  localparam bit LaneWriteAlways[Lanes] = '{0, 0, 0, 0, 0, 1, 1};
  localparam int DataWidth = 12;
  localparam int ResetCycles = 4;
  localparam int Cycles = 200000;
  localparam int WatchdogCycles = Cycles + 100;
  localparam int PhaseCycles = 64;
  localparam int ResetPerMille = 1;
  localparam int MinFullCycles = 200;
  localparam int MinBothCycles = 1000;
  localparam int MinFullBothCycles = 100;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Reset is driven like a flop, so every lane sees the value sampled next.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle < ResetCycles) begin
      rst_n <= 1'b0;
    end else if (cycle < Cycles) begin
      rst_n <= ($urandom_range(999) >= ResetPerMille);
    end else begin
      rst_n <= 1'b1;
    end

    if (cycle > WatchdogCycles) begin
      $display("FAIL kq_fifo_tb: watchdog expired at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // ===========================================================================
  // One FIFO and reference queue per depth
  // ===========================================================================

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    localparam int Depth = LaneDepth[lane];
    localparam int CountWidth = $clog2(Depth + 1);

    logic                  push;
    logic [ DataWidth-1:0] push_data;
    logic                  full;
    logic                  pop;
    logic [ DataWidth-1:0] pop_data;
    logic                  empty;
    logic [CountWidth-1:0] count;

    logic [ DataWidth-1:0] model        [$];
    bit                    checking;
    int                    push_percent;
    int                    pop_percent;
    int                    full_cycles;
    int                    both_cycles;
    int                    full_both_cycles;

    kq_fifo #(
        .Width      (DataWidth),
        .Depth      (Depth),
        .WriteAlways(LaneWriteAlways[lane])
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (push),
        .push_data(push_data),
        .full     (full),
        .pop      (pop),
        .pop_data (pop_data),
        .empty    (empty),
        .count    (count)
    );

    // Compare on the falling edge, then draw the requests for the next rising edge
    initial begin
      checking     = 1'b0;
      full_cycles  = 0;
      both_cycles  = 0;
      full_both_cycles = 0;
      push_percent = 50;
      pop_percent  = 50;
      push         = 1'b0;
      pop          = 1'b0;

      forever begin
        @(negedge clk);
        if (checking) begin
          if (empty != (model.size() == 0) || full != (model.size() == Depth) ||
              int'(count) != model.size()) begin
            $display("FAIL lane %0d cycle %0d: count %0d full %0b empty %0b, model holds %0d",
                     lane, cycle, count, full, empty, model.size());
            errors++;
          end else if (!empty && pop_data != model[0]) begin
            $display("FAIL lane %0d cycle %0d: head %h, expected %h", lane, cycle, pop_data,
                     model[0]);
            errors++;
          end
        end

        if (cycle % PhaseCycles == 0) begin
          push_percent = $urandom_range(10, 90);
          pop_percent  = $urandom_range(10, 90);
        end

        pop       = !empty && ($urandom_range(99) < pop_percent);
        push      = (!full || pop) && ($urandom_range(99) < push_percent);
        push_data = DataWidth'($urandom);

        if (!rst_n) begin
          model.delete();
          checking = 1'b1;
        end else begin
          if (pop) begin
            void'(model.pop_front());
          end
          if (push) begin
            model.push_back(push_data);
          end
          if (full) begin
            full_cycles++;
          end
          if (push && pop) begin
            both_cycles++;
          end
          if (push && pop && full) begin
            full_both_cycles++;
          end
        end

        if (cycle == Cycles && (full_cycles < MinFullCycles ||
            (Depth > 1 && both_cycles < MinBothCycles) ||
            full_both_cycles < MinFullBothCycles)) begin
          $display("FAIL lane %0d: full in %0d cycles, push with pop in %0d (%0d while full)",
                   lane, full_cycles, both_cycles, full_both_cycles);
          errors++;
        end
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

    wait (cycle == Cycles + 2);

    if (errors == 0) begin
      $display("PASS kq_fifo_tb (%0d cycles, %0d lanes)", cycle, Lanes);
      $finish;
    end else begin
      $display("FAIL kq_fifo_tb: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
