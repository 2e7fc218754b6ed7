// =============================================================================
// kq_prog_fetch_formal.sv : bank lock proof of kq_prog_fetch
// =============================================================================

module kq_prog_fetch_formal
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        host_valid,
    input logic                        host_write,
    input logic                        host_rmw,
    input logic [MemLineAddrWidth-1:0] host_line,

    input logic word_ready,
    input logic restart,
    input logic swap,
    input logic busy,
    input logic bank_write,
    input logic bank_value,
    input logic arm,
    input logic disarm
);

  localparam int Banks = 2;
  localparam int HalfDelay = MemRspLatency + 1;

  logic                     word_valid;
  logic [   InstrWidth-1:0] word;
  logic [ProgAddrWidth-1:0] word_addr;
  logic                     word_past_end;
  logic                     swap_ready;
  logic                     active_bank;
  logic                     armed;

  kq_mem_if host ();

  assign host.valid = host_valid;
  assign host.write = host_write;
  assign host.rmw   = host_rmw;
  assign host.line  = host_line;
  assign host.wdata = '0;

  kq_prog_fetch u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .host         (host),
      .word_valid   (word_valid),
      .word_ready   (word_ready),
      .word         (word),
      .word_addr    (word_addr),
      .word_past_end(word_past_end),
      .restart      (restart),
      .swap         (swap),
      .busy         (busy),
      .swap_ready   (swap_ready),
      .bank_write   (bank_write),
      .bank_value   (bank_value),
      .arm          (arm),
      .disarm       (disarm),
      .active_bank  (active_bank),
      .armed        (armed)
  );

  // ===========================================================================
  // Read halves in flight
  // ===========================================================================

  // The memory port sends the write half of a read-modify-write in the cycle
  // after an accepted read half answers, to the same line, and at no other
  // time. The model follows each read half to its answer.
  logic [       HalfDelay-1:0] half_read;
  logic [MemLineAddrWidth-1:0] half_line  [HalfDelay];
  logic                        error_last;
  logic                        write_due;
  logic                        write_half;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_read <= '0;
    end else begin
      half_read <= {half_read[HalfDelay-2:0], host_valid && !host_write && host_rmw};
    end
    error_last   <= host.rsp_error;
    half_line[0] <= host_line;
    for (int n = 1; n < HalfDelay; n++) begin
      half_line[n] <= half_line[n-1];
    end
  end

  assign write_due  = half_read[HalfDelay-1] && !error_last;
  assign write_half = host_valid && host_write && host_rmw;

  // ===========================================================================
  // Environment
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
      assume (write_half == write_due);
      if (write_due) begin
        assume (host_line == half_line[HalfDelay-1]);
      end
      if (restart && swap) begin
        assume (swap_ready);
      end
      if (bank_write) begin
        assume (!busy && !armed);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [Banks-1:0] locked;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      locked[b] = (b == int'(active_bank)) ? busy : armed;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < Banks; b++) begin
        // only the write half of an accepted read reaches a locked bank
        if (locked[b] && u_dut.ram_write[b]) begin
          assert (write_due);
        end
        if (locked[b] && u_dut.host_use[b]) begin
          assert (write_due);
        end
      end
    end
  end

  // ===========================================================================
  // Cover
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (armed && u_dut.ram_write[!active_bank]);
      cover (busy && u_dut.ram_write[active_bank]);
      cover (armed && host_valid && host_write && !host_rmw && host_line[ProgLineAddrWidth] != active_bank);
    end
  end

  // reset in the first cycle
  logic past_valid = 1'b0;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  always_comb begin
    if (!past_valid) begin
      assume (!rst_n);
    end
  end

endmodule
