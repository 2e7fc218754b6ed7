// =============================================================================
// kq_ram_1r1w_tb.sv : random access test of kq_ram_1r1w
// =============================================================================

module kq_ram_1r1w_tb;

  localparam int Lanes = 5;
  localparam int LaneDepth[Lanes] = '{64, 64, 16, 64, 24};
  localparam int LaneWidth[Lanes] = '{64, 128, 24, 32, 8};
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
      $display("FAIL kq_ram_1r1w_tb: watchdog expired at cycle %0d", cycle);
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

    logic                 read_en;
    logic [AddrWidth-1:0] read_addr;
    logic [    Width-1:0] read_data;
    logic                 write_en;
    logic [AddrWidth-1:0] write_addr;
    logic [    Width-1:0] write_data;

    logic [    Width-1:0] model          [Depth];
    bit                   written        [Depth];
    logic [    Width-1:0] expect_data;
    bit                   expect_known;
    bit                   read_last;
    logic [    Width-1:0] held;
    int                   checked_reads;
    int                   old_data_reads;

    kq_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_dut (
        .clk       (clk),
        .read_en   (read_en),
        .read_addr (read_addr),
        .read_data (read_data),
        .write_en  (write_en),
        .write_addr(write_addr),
        .write_data(write_data)
    );

    // Compare on the falling edge, then draw the access for the next rising edge
    initial begin
      read_en        = 1'b0;
      write_en       = 1'b0;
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
          if (read_data != expect_data) begin
            $display("FAIL lane %0d cycle %0d: read %h, expected %h", lane, cycle, read_data,
                     expect_data);
            errors++;
          end
        end else if (!read_last && cycle > 1 && read_data != held) begin
          $display("FAIL lane %0d cycle %0d: idle output moved from %h to %h", lane, cycle, held,
                   read_data);
          errors++;
        end
        held = read_data;

        for (int chunk = 0; chunk < Chunks; chunk++) begin
          write_data = (write_data << 32) | Width'($urandom);
        end
        read_en    = ($urandom_range(99) < 60);
        write_en   = ($urandom_range(99) < 60);
        read_addr  = draw_address();
        write_addr = draw_address();

        read_last  = read_en;
        if (read_en) begin
          expect_known = written[read_addr];
          expect_data  = model[read_addr];
          if (write_en && read_addr == write_addr && written[read_addr]) begin
            old_data_reads++;
          end
        end
        if (write_en) begin
          model[write_addr]   = write_data;
          written[write_addr] = 1'b1;
        end

        if (cycle == Cycles && (checked_reads < MinCheckedReads ||
                                old_data_reads < MinOldDataReads)) begin
          $display("FAIL lane %0d: %0d reads checked, %0d of them at the written address", lane,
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
      $display("PASS kq_ram_1r1w_tb (%0d cycles, %0d shapes)", cycle, Lanes);
      $finish;
    end else begin
      $display("FAIL kq_ram_1r1w_tb: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
