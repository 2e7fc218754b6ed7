// =============================================================================
// kq_fetch_supply_formal.sv : word supply proof of kq_prog_fetch and kq_decode
// =============================================================================

module kq_fetch_supply_formal
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        host_valid,
    input logic                        host_write,
    input logic                        host_rmw,
    input logic [MemLineAddrWidth-1:0] host_line,

    input logic                           instr_ready,
    input logic                           restart,
    input logic                           swap,
    input logic                           busy,
    input logic                           bank_write,
    input logic                           bank_value,
    input logic                           arm,
    input logic                           disarm,
    input logic      [ChannelIdWidth-1:0] channel_index,
    input env_desc_t [     NumEnvIds-1:0] env_desc,
    input logic      [    EnvIdWidth-1:0] env_count
);

  // First cycle after a restart from which decode offers a word in every
  // cycle, as assumed by kq_issue_queue.
  localparam int SwapSupply = 2;
  localparam int PrimeSupply = 6;

  localparam int HalfDelay = MemRspLatency + 1;
  localparam int AgeWidth = 4;
  localparam logic [AgeWidth-1:0] AgeMax = '1;

  logic                     word_valid;
  logic                     word_ready;
  logic [   InstrWidth-1:0] word;
  logic [ProgAddrWidth-1:0] word_addr;
  logic                     word_past_end;
  logic                     fetch_restart;
  logic                     fetch_swap;
  logic                     fetch_busy;
  logic                     swap_ready;
  logic                     active_bank;
  logic                     armed;

  kq_mem_if host ();
  kq_env_if env ();
  kq_instr_if instr ();

  assign host.valid = host_valid;
  assign host.write = host_write;
  assign host.rmw   = host_rmw;
  assign host.line  = host_line;
  assign host.wdata = '0;

  assign env.desc  = env_desc;
  assign env.count = env_count;

  assign instr.ready   = instr_ready;
  assign instr.restart = restart;
  assign instr.swap    = swap;
  assign instr.busy    = busy;

  kq_prog_fetch u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .host         (host),
      .word_valid   (word_valid),
      .word_ready   (word_ready),
      .word         (word),
      .word_addr    (word_addr),
      .word_past_end(word_past_end),
      .restart      (fetch_restart),
      .swap         (fetch_swap),
      .busy         (fetch_busy),
      .swap_ready   (swap_ready),
      .bank_write   (bank_write),
      .bank_value   (bank_value),
      .arm          (arm),
      .disarm       (disarm),
      .active_bank  (active_bank),
      .armed        (armed)
  );

  kq_decode u_decode (
      .clk             (clk),
      .rst_n           (rst_n),
      .channel_index   (channel_index),
      .word_valid      (word_valid),
      .word_ready      (word_ready),
      .word            (word),
      .word_addr       (word_addr),
      .word_past_end   (word_past_end),
      .fetch_restart   (fetch_restart),
      .fetch_swap      (fetch_swap),
      .fetch_busy      (fetch_busy),
      .fetch_swap_ready(swap_ready),
      .env             (env),
      .instr           (instr)
  );

  // ===========================================================================
  // Read halves in flight
  // ===========================================================================

  // The memory port sends the write half of a read-modify-write in the cycle
  // after an accepted read half answers, to the same line, and at no other
  // time.
  logic [       HalfDelay-1:0] half_read;
  logic [       HalfDelay-1:0] half_taken;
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
    error_last    <= host.rsp_error;
    half_taken[0] <= u_fetch.host_accept;
    half_line[0]  <= host_line;
    for (int n = 1; n < HalfDelay; n++) begin
      half_taken[n] <= half_taken[n-1];
      half_line[n]  <= half_line[n-1];
    end
  end

  assign write_due  = half_read[HalfDelay-1] && !error_last;
  assign write_half = host_valid && host_write && host_rmw;

  // ===========================================================================
  // Restart history
  // ===========================================================================

  logic                restarted;
  logic                by_prime;
  logic [AgeWidth-1:0] age;
  logic                held_busy;
  logic                halt_pushed;
  logic                pushed;
  logic                supply_due;

  assign pushed = instr.valid && instr.ready;

  // age counts the cycles since the last restart, 0 in the restart cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restarted   <= 1'b0;
      by_prime    <= 1'b0;
      age         <= '0;
      held_busy   <= 1'b0;
      halt_pushed <= 1'b0;
    end else if (restart) begin
      restarted   <= 1'b1;
      by_prime    <= !swap;
      age         <= AgeWidth'(1);
      held_busy   <= 1'b1;
      halt_pushed <= 1'b0;
    end else begin
      age         <= (age == AgeMax) ? AgeMax : age + 1'b1;
      held_busy   <= held_busy && busy;
      halt_pushed <= halt_pushed || (pushed && instr.instr.halt);
    end
  end

  assign supply_due = restarted && held_busy && !halt_pushed && !restart &&
      (age >= AgeWidth'(by_prime ? PrimeSupply : SwapSupply));

  // ===========================================================================
  // Environment
  // ===========================================================================

  // A prime restarts an idle channel, and a swap restart comes from a busy one
  // with a completed arm.
  always_comb begin
    if (rst_n) begin
      assume (write_half == write_due);
      if (write_due) begin
        assume (host_line == half_line[HalfDelay-1]);
      end
      if (restart && swap) begin
        assume (swap_ready && busy);
      end
      if (restart && !swap) begin
        assume (!busy);
      end
      if (bank_write) begin
        assume (!busy && !armed);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (supply_due) begin
        assert (instr.valid);
      end
      if (instr.valid && !instr.instr.halt) begin
        assert (instr.instr.op inside {OP_STA, OP_STF, OP_STP, OP_STAP, OP_RDO, OP_WAIT,
                                       OP_SYNC, OP_BAR, OP_END});
        if (!(instr.instr.op inside {OP_SYNC, OP_BAR})) begin
          assert (instr.instr.duration != '0);
        end
        if (instr.instr.op == OP_END) begin
          assert (instr.instr.duration >= DurationWidth'(LSwap));
        end
      end
    end
  end

  // ===========================================================================
  // Invariants for the induction
  // ===========================================================================

  localparam int Banks = 2;
  localparam int CountWidth = 3;
  localparam int LineCountWidth = ProgLineAddrWidth + 1;
  localparam int WordCountWidth = ProgAddrWidth + 1;
  localparam int PrimeRead = PrimeSupply - 2;
  localparam int WordShift = $clog2(InstrPerLine);

  logic [LineCountWidth-1:0] held;
  logic [    CountWidth-1:0] open_reads[Banks];
  logic                      running;

  assign held = LineCountWidth'(u_fetch.slot_valid[0]) + LineCountWidth'(u_fetch.slot_valid[1]) +
      LineCountWidth'(u_fetch.read_pending);

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      open_reads[b] = '0;
      for (int n = 0; n < HalfDelay; n++) begin
        if (half_read[n] && half_taken[n] && (half_line[n][ProgLineAddrWidth] == b)) begin
          open_reads[b] = open_reads[b] + 1'b1;
        end
      end
    end
  end

  // From here on no host access holds the port of the active bank.
  assign running = restarted && held_busy && !restart &&
      (age >= AgeWidth'(by_prime ? PrimeRead : 0));

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // line buffer
      assert (u_fetch.word_index == u_fetch.word_count[WordShift-1:0]);
      assert (u_fetch.slot_valid[u_fetch.head] || !u_fetch.slot_valid[!u_fetch.head]);
      assert (u_fetch.tail == (u_fetch.head ^ u_fetch.slot_valid[0] ^ u_fetch.slot_valid[1]));
      assert (u_fetch.slot_valid[u_fetch.head] || (u_fetch.word_index == '0));
      assert (held <= LineCountWidth'(2));
      assert (u_fetch.next_line == u_fetch.word_count[WordCountWidth-1:WordShift] + held);
      assert (!u_fetch.next_line[ProgLineAddrWidth] ||
              (u_fetch.next_line[ProgLineAddrWidth-1:0] == '0));
      assert (!u_fetch.word_count[ProgAddrWidth] || (u_fetch.word_count[ProgAddrWidth-1:0] == '0));
      assert (!u_fetch.marker_sent || u_fetch.word_count[ProgAddrWidth]);

      // read-modify-writes in flight
      if (half_read[0]) begin
        assert (u_fetch.rsp_refused == !half_taken[0]);
      end
      if (half_read[1]) begin
        assert (host.rsp_error == !half_taken[1]);
      end
      if (half_read[2]) begin
        assert (error_last == !half_taken[2]);
      end
      for (int b = 0; b < Banks; b++) begin
        assert (u_fetch.rmw_count[b] == open_reads[b]);
      end
      for (int n = 0; n < HalfDelay; n++) begin
        if (restarted && held_busy && (age >= AgeWidth'(n + 2)) && half_read[n] &&
            (half_line[n][ProgLineAddrWidth] == active_bank)) begin
          assert (!half_taken[n]);
        end
      end
      if (running) begin
        assert (u_fetch.rmw_count[active_bank] == '0);
      end

      // stream after a restart
      if (restarted && !restart && (age != AgeMax)) begin
        assert (u_fetch.next_line <= LineCountWidth'(age));
      end
      if (running && (age > AgeWidth'(by_prime ? PrimeRead : 0)) &&
          !u_fetch.word_count[ProgAddrWidth]) begin
        assert (held != '0);
      end
      if (restarted && !restart && u_fetch.marker_sent && !halt_pushed) begin
        assert (instr.valid && instr.instr.halt);
      end
    end
  end

  // ===========================================================================
  // Cover
  // ===========================================================================

  logic valid_last;

  always_ff @(posedge clk) begin
    valid_last <= instr.valid;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (by_prime && (age == AgeWidth'(PrimeSupply)) && instr.valid && !valid_last);
      cover (restarted && !by_prime && (age == AgeWidth'(SwapSupply)) && instr.valid);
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
