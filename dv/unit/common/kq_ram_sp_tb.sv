// =============================================================================
// kq_ram_sp_tb.sv : random access test of kq_ram_sp
// =============================================================================

module kq_ram_sp_tb;

  localparam int Lanes = 4;
  localparam int LaneDepth[Lanes] = '{256, 16, 48, 128};
  localparam int LaneWidth[Lanes] = '{256, 32, 20, 32};
  localparam int Cycles = 100000;
  localparam int WatchdogCycles = Cycles + 100;
  localparam int HotAddresses = 4;
  localparam int MinCheckedReads = 10000;
  localparam int MinOldDataReads = 500;

  logic clk;
  int   cycle;
  int   errors;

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
      $display("FAIL kq_ram_sp_tb: watchdog expired at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // ===========================================================================
  // One RAM and reference array per shape
  // ===========================================================================

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    localparam int Depth = LaneDepth[lane];
    localparam int Width = LaneWidth[lane];
    localparam int AddrWidth = $clog2(Depth);
    localparam int Chunks = (Width + 31) / 32;

    logic                 en;
    logic                 write;
    logic [AddrWidth-1:0] addr;
    logic [    Width-1:0] wdata;
    logic [    Width-1:0] rdata;

    logic [    Width-1:0] model          [Depth];
    bit                   written        [Depth];
    logic [    Width-1:0] expect_data;
    bit                   expect_known;
    bit                   read_last;
    logic [    Width-1:0] held;
    int                   checked_reads;
    int                   old_data_reads;

    kq_ram_sp #(
        .Depth(Depth),
        .Width(Width)
    ) u_dut (
        .clk  (clk),
        .en   (en),
        .write(write),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    // Compare on the falling edge, then draw the access for the next rising edge
    initial begin
      en             = 1'b0;
      write          = 1'b0;
      read_last      = 1'b0;
      expect_known   = 1'b0;
      checked_reads  = 0;
      old_data_reads = 0;
      for (int word = 0; word < Depth; word++) begin
        written[word] = 1'b0;
      end

      forever begin
        @(negedge clk);
        if (read_last && expect_known) begin
          checked_reads++;
          if (rdata != expect_data) begin
            $display("FAIL lane %0d cycle %0d: read %h, expected %h", lane, cycle, rdata,
                     expect_data);
            errors++;
          end
        end else if (!read_last && cycle > 1 && rdata != held) begin
          $display("FAIL lane %0d cycle %0d: idle output moved from %h to %h", lane, cycle, held,
                   rdata);
          errors++;
        end
        held = rdata;

        for (int chunk = 0; chunk < Chunks; chunk++) begin
          wdata = (wdata << 32) | Width'($urandom);
        end
        en    = ($urandom_range(99) < 70);
        write = ($urandom_range(99) < 50);
        addr  = draw_address();

        read_last = en;
        if (en) begin
          expect_known = written[addr];
          expect_data  = model[addr];
          if (write && written[addr]) begin
            old_data_reads++;
          end
          if (write) begin
            model[addr]   = wdata;
            written[addr] = 1'b1;
          end
        end

        if (cycle == Cycles && (checked_reads < MinCheckedReads ||
                                old_data_reads < MinOldDataReads)) begin
          $display("FAIL lane %0d: %0d reads checked, %0d of them during a write", lane,
                   checked_reads, old_data_reads);
          errors++;
        end
      end
    end

    // Half of the accesses go to a few low addresses to force collisions
    function automatic logic [AddrWidth-1:0] draw_address();
      if ($urandom_range(1) == 0) begin
        return AddrWidth'($urandom_range(HotAddresses - 1));
      end
      return AddrWidth'($urandom_range(Depth - 1));
    endfunction
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  initial begin
    cycle  = 0;
    errors = 0;

    wait (cycle == Cycles + 2);

    if (errors == 0) begin
      $display("PASS kq_ram_sp_tb (%0d cycles, %0d shapes)", cycle, Lanes);
      $finish;
    end else begin
      $display("FAIL kq_ram_sp_tb: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
