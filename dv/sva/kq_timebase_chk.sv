// =============================================================================
// kq_timebase_chk.sv : bound assertions for kq_timebase
// =============================================================================

module kq_timebase_chk
  import kq_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input time_t                       now,
    input logic      [NumChannels-1:0] prime,
    input logic      [NumChannels-1:0] go,
    input logic      [NumChannels-1:0] frames_clear,
    input logic      [  NumInputs-1:0] ro_clear,
    input logic                        accept,
    input logic      [NumChannels-1:0] command_mask,
    input logic      [  NumInputs-1:0] command_ro_clear,
    input logic      [NumChannels-1:0] busy,
    input logic      [NumChannels-1:0] primed,
    input logic                        refused,
    input err_code_e                   refused_code
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Time base
  // ===========================================================================

  a_time_reset :
  assert property (disable iff (1'b0) !rst_n |=> now == '0)
  else $error("kq_timebase_chk: time base not zero after reset");

  a_time_step :
  assert property ($past(rst_n) |-> now == $past(now) + 1'b1)
  else $error("kq_timebase_chk: time base did not advance by one");

  // ===========================================================================
  // Prime and go
  // ===========================================================================

  logic [NumChannels-1:0] armed;
  logic [  NumInputs-1:0] armed_ro_clear[NumChannels];
  logic [  NumInputs-1:0] go_ro_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= '0;
    end else begin
      armed <= (armed & ~go) | prime;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumChannels; c++) begin
      if (accept && command_mask[c]) begin
        armed_ro_clear[c] <= command_ro_clear;
      end
    end
  end

  always_comb begin
    go_ro_clear = '0;
    for (int c = 0; c < NumChannels; c++) begin
      if (go[c]) begin
        go_ro_clear = go_ro_clear | armed_ro_clear[c];
      end
    end
  end

  for (genvar c = 0; c < NumChannels; c++) begin : g_channel
    a_prime_idle :
    assert property (prime[c] |-> !busy[c])
    else $error("kq_timebase_chk: prime to busy channel %0d", c);

    a_prime_pulse :
    assert property (prime[c] |=> !prime[c])
    else $error("kq_timebase_chk: prime to channel %0d held", c);

    // PRIMED one cycle after prime
    a_prime_taken :
    assert property (prime[c] |=> primed[c])
    else $error("kq_timebase_chk: channel %0d not PRIMED after prime", c);

    a_go_after_prime :
    assert property (go[c] |-> armed[c] && !prime[c])
    else $error("kq_timebase_chk: go to channel %0d without an earlier prime", c);

    a_go_pulse :
    assert property (go[c] |=> !go[c])
    else $error("kq_timebase_chk: go to channel %0d held", c);

    a_clear_with_go :
    assert property (frames_clear[c] |-> go[c])
    else $error("kq_timebase_chk: frames_clear to channel %0d without go", c);
  end

  // ===========================================================================
  // Readout clear
  // ===========================================================================

  // The clear fires in S0-1, L_ANN+1 cycles after go, and a reset in between
  // drops it.
  int unsigned run_cycles;

  always_ff @(posedge clk) begin
    run_cycles <= !rst_n ? 0 : (run_cycles > LAnn + 1) ? run_cycles : run_cycles + 1;
  end

  a_ro_clear_with_go :
  assert property (ro_clear != '0 |-> $past(go, LAnn + 1) != '0)
  else $error("kq_timebase_chk: readout clear %b without go", ro_clear);

  a_ro_clear_mask :
  assert property (run_cycles > LAnn + 1 |-> ro_clear == $past(go_ro_clear, LAnn + 1))
  else
    $error(
        "kq_timebase_chk: readout clear %b, the started commands name %b",
        ro_clear,
        $past(
            go_ro_clear, LAnn + 1
        )
    );

  // ===========================================================================
  // Refusal
  // ===========================================================================

  a_refused_code :
  assert property (refused |-> refused_code inside {ERR_START_BUSY, ERR_START_TIME,
                                                    ERR_START_RO_CLEAR})
  else $error("kq_timebase_chk: refusal with code %0h", refused_code);

  a_refused_no_prime :
  assert property (refused |-> prime == '0)
  else $error("kq_timebase_chk: prime with a refusal");

endmodule

bind kq_timebase kq_timebase_chk u_kq_timebase_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .now             (now),
    .prime           (prime),
    .go              (go),
    .frames_clear    (frames_clear),
    .ro_clear        (ro_clear),
    .accept          (accept),
    .command_mask    (command_mask),
    .command_ro_clear(command_ro_clear),
    .busy            (busy),
    .primed          (primed),
    .refused         (refused),
    .refused_code    (refused_code)
);
