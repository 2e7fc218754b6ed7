// =============================================================================
// kq_issue_queue_formal.sv : queue occupancy proof of kq_issue
// =============================================================================

module kq_issue_queue_formal
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic   instr_valid,
    input instr_t instr_word,
    input logic   swap_ready,

    input logic prime,
    input logic go,
    input logic frames_clear,
    input logic link_stop,

    input logic [  NumTriggers-1:0] edge_seen,
    input logic [  NumTriggers-1:0] broken,
    input logic                     release_go,
    input logic                     timed_out,
    input logic                     member_failed,
    input logic [NumResultBits-1:0] outcome_value,
    input logic [NumResultBits-1:0] outcome_valid,
    input logic [NumResultBits-1:0] outcome_invalid,
    input logic [NumResultBits-1:0] outcome_pending,
    input logic [NumResultBits-1:0] outcome_default,
    input logic                     stop,
    input logic [ TimeoutWidth-1:0] default_timeout
);

  // ===========================================================================
  // Supply and start contracts
  // ===========================================================================

  // First cycle after a restart from which decode offers a word in every
  // cycle, as proved for kq_prog_fetch and kq_decode together.
  localparam int SwapSupply = 2;
  localparam int PrimeSupply = 6;

  // The time base sends go L_START - L_ANN - 5 cycles after the prime.
  localparam int GoAfterPrime = LStart - LAnn - 5;
  localparam int AgeWidth = 4;
  localparam logic [AgeWidth-1:0] AgeMax = '1;

  ch_state_e                     state;
  err_code_e                     halt_code;
  logic      [ProgAddrWidth-1:0] halt_addr;
  logic      [ProgAddrWidth-1:0] pc;
  logic                          busy;
  logic                          late_flag_set;
  logic                          invalid_flag_set;

  kq_instr_if instr ();
  kq_ctrl_if ctrl ();
  kq_start_if start ();
  kq_trig_if trig ();
  kq_bar_if bar ();
  kq_rdo_if rdo ();
  kq_outcome_if outcome ();
  kq_err_if err ();

  assign instr.valid           = instr_valid;
  assign instr.instr           = instr_word;
  assign instr.swap_ready      = swap_ready;
  assign start.prime           = prime;
  assign start.go              = go;
  assign start.frames_clear    = frames_clear;
  assign start.stop            = link_stop;
  assign trig.edge_seen        = edge_seen;
  assign trig.broken           = broken;
  assign bar.release_go        = release_go;
  assign bar.timed_out         = timed_out;
  assign bar.member_failed     = member_failed;
  assign outcome.value         = outcome_value;
  assign outcome.valid         = outcome_valid;
  assign outcome.invalid       = outcome_invalid;
  assign outcome.pending       = outcome_pending;
  assign outcome.default_value = outcome_default;
  assign outcome.delivered     = '0;

  kq_issue u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .channel_index   ('0),
      .instr           (instr),
      .ctrl            (ctrl),
      .start           (start),
      .trig            (trig),
      .bar             (bar),
      .rdo             (rdo),
      .outcome         (outcome),
      .err             (err),
      .stop            (stop),
      .default_timeout (default_timeout),
      .state           (state),
      .halt_code       (halt_code),
      .halt_addr       (halt_addr),
      .pc              (pc),
      .busy            (busy),
      .late_flag_set   (late_flag_set),
      .invalid_flag_set(invalid_flag_set)
  );

  // ===========================================================================
  // Restart history
  // ===========================================================================

  logic                restarted;
  logic                by_prime;
  logic [AgeWidth-1:0] age;
  logic                held_busy;
  logic                halt_pushed;
  logic                primed;
  logic [AgeWidth-1:0] prime_age;
  logic                go_seen;
  logic                pushed;

  assign pushed = instr.valid && instr.ready;

  // age counts the cycles since the last restart, 0 in the restart cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restarted   <= 1'b0;
      by_prime    <= 1'b0;
      age         <= '0;
      held_busy   <= 1'b0;
      halt_pushed <= 1'b0;
      primed      <= 1'b0;
      prime_age   <= '0;
      go_seen     <= 1'b0;
    end else begin
      if (instr.restart) begin
        restarted   <= 1'b1;
        by_prime    <= prime;
        age         <= AgeWidth'(1);
        held_busy   <= 1'b1;
        halt_pushed <= 1'b0;
      end else begin
        age         <= (age == AgeMax) ? AgeMax : age + 1'b1;
        held_busy   <= held_busy && busy;
        halt_pushed <= halt_pushed || (pushed && instr.instr.halt);
      end

      if (prime) begin
        primed    <= 1'b1;
        prime_age <= AgeWidth'(1);
        go_seen   <= 1'b0;
      end else begin
        prime_age <= (prime_age == AgeMax) ? AgeMax : prime_age + 1'b1;
        go_seen   <= go_seen || go;
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic supply_due;

  assign supply_due = restarted && held_busy && !halt_pushed && !instr.restart &&
      (age >= AgeWidth'(by_prime ? PrimeSupply : SwapSupply));

  always_comb begin
    if (rst_n) begin
      if (supply_due) begin
        assume (instr_valid);
      end

      // decode passes only legal words without the halt flag
      if (instr_valid && !instr_word.halt) begin
        assume (instr_word.op inside {OP_STA, OP_STF, OP_STP, OP_STAP, OP_RDO, OP_WAIT,
                                      OP_SYNC, OP_BAR, OP_END});
        if (!(instr_word.op inside {OP_SYNC, OP_BAR})) begin
          assume (instr_word.duration != '0);
        end
        if (instr_word.op == OP_END) begin
          assume (instr_word.duration >= DurationWidth'(LSwap));
        end
      end

      // the time base primes an idle channel and sends one go per prime
      if (prime) begin
        assume (!busy);
      end
      if (go) begin
        assume (primed && !prime && !go_seen && prime_age >= AgeWidth'(GoAfterPrime));
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!(u_dut.take && u_dut.queue_empty));
    end
  end

  // ===========================================================================
  // Cover
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (u_dut.take && u_dut.first && (prime_age == AgeWidth'(GoAfterPrime + 1)) &&
             (u_dut.u_queue.count == 4'd1));
      cover (u_dut.take && !by_prime && restarted && (age == AgeWidth'(LSwap - LAnn - 1)));
      cover (u_dut.illegal && halt_pushed && (u_dut.u_queue.count == 4'd1) && !instr_valid);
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
