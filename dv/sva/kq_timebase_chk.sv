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
    input err_code_e                   refused_code,
    input logic                        command_valid,
    input logic      [NumChannels-1:0] pending,
    input logic      [  NumInputs-1:0] ro_window,
    input logic                        load,
    input time_t                       load_time,
    input logic                        load_take,
    input logic                        load_taken,
    input logic                        load_refused,
    input logic                        link_stop,
    input logic                        stop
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
  assert property ($past(rst_n) && !load_taken |-> now == $past(now) + 1'b1)
  else $error("kq_timebase_chk: time base did not advance by one");

  // ===========================================================================
  // Link load and stop
  // ===========================================================================

  a_load_time :
  assert property (load_taken |-> now == $past(load_time))
  else $error("kq_timebase_chk: time base does not read the load time after a load");

  a_load_answer :
  assert property (load |=> load_taken ^ load_refused)
  else $error("kq_timebase_chk: load answered %b %b", load_taken, load_refused);

  a_load_answer_asked :
  assert property (load_taken || load_refused |-> $past(load))
  else $error("kq_timebase_chk: load answer without a load");

  a_load_idle :
  assert property (load_taken |-> $past(
      busy == '0 && prime == '0 && pending == '0 && ro_window == '0
  ))
  else $error("kq_timebase_chk: load taken while the chip was not idle");

  a_load_refused_busy :
  assert property (load_refused |-> $past(
      busy != '0 || prime != '0 || pending != '0 || ro_window != '0
  ))
  else $error("kq_timebase_chk: load refused on an idle chip");

  a_align_refusal :
  assert property (command_valid && (load_take || load_taken) |-> !accept)
  else $error("kq_timebase_chk: START accepted next to a taken load");

  a_stop_lag :
  assert property (link_stop |-> ##(LLinkStop-2) stop)
  else $error("kq_timebase_chk: link stop not passed on in X + L_LINK_STOP - 1");

  a_stop_from_link :
  assert property (stop |-> $past(link_stop, LLinkStop - 2))
  else $error("kq_timebase_chk: channel stop without a link stop");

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
                                                    ERR_START_RO_CLEAR, ERR_START_ALIGN})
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
    .refused_code    (refused_code),
    .command_valid   (command_valid),
    .pending         (pending),
    .ro_window       (ro_window),
    .load            (align.load),
    .load_time       (align.load_time),
    .load_take       (load_take),
    .load_taken      (align.taken),
    .load_refused    (align.refused),
    .link_stop       (align.stop),
    .stop            (link_stop[StopDelay-1])
);
