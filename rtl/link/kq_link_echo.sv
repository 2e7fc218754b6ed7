// =============================================================================
// kq_link_echo.sv : echo requester and delay of the UP link
// =============================================================================

module kq_link_echo
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // cadence
    input  logic                              active,
    input  logic                              cadence_restart,
    input  logic [LinkIntervalValueWidth-1:0] interval,
    output logic                              push,
    output logic [          LinkSeqWidth-1:0] push_seq,

    // reply in its event cycle
    input logic                                 reply,
    input logic        [      LinkSeqWidth-1:0] reply_seq,
    input logic                                 reply_count_saturated,
    input logic                                 reply_hold_saturated,
    input logic        [    LinkDelayWidth-1:0] reply_rtt,
    input logic signed [    LinkDelayWidth+1:0] reply_net,
    input logic        [LinkRxLatencyWidth-1:0] reply_r_up,
    input logic        [LinkRxLatencyWidth-1:0] reply_r_down,

    // reply of the next cycle
    input  logic                                 reply_next,
    input  logic        [      LinkSeqWidth-1:0] reply_seq_next,
    input  logic                                 reply_count_saturated_next,
    input  logic                                 reply_hold_saturated_next,
    input  logic        [    LinkDelayWidth-1:0] reply_rtt_next,
    input  logic signed [    LinkDelayWidth+1:0] reply_net_next,
    input  logic        [LinkRxLatencyWidth-1:0] reply_r_up_next,
    input  logic        [LinkRxLatencyWidth-1:0] reply_r_down_next,
    output logic                                 differ_next,

    // state of the follower
    input  logic                                      measuring,
    input  logic                                      restart,
    input  logic                                      clear_count,
    input  logic        [LinkEchoCountValueWidth-1:0] count_target,
    input  logic signed [          LinkTrimWidth-1:0] trim,
    output logic                                      take,
    output logic                                      differ,

    // delay taken
    output logic [    LinkDelayWidth-1:0] delay,
    output logic [    LinkDelayWidth-1:0] delay_rtt,
    output logic [LinkRxLatencyWidth-1:0] delay_r_up,
    output logic [LinkRxLatencyWidth-1:0] delay_r_down,
    output logic                          odd,

    // dropped reply
    output logic                      error,
    output logic [ErrDetailWidth-1:0] error_detail
);

  localparam int IntervalWidth = LinkIntervalValueWidth;
  localparam int CountWidth = LinkEchoCountValueWidth;

  typedef struct packed {
    logic [LinkDelayWidth-1:0]     rtt;
    logic [LinkRxLatencyWidth-1:0] r_up;
    logic [LinkRxLatencyWidth-1:0] r_down;
  } result_t;

  // ===========================================================================
  // Request cadence
  // ===========================================================================

  logic [IntervalWidth-1:0] timer;
  logic                     running;
  logic [ LinkSeqWidth-1:0] next_seq;

  assign push     = active && (cadence_restart || (running && timer == interval));
  assign push_seq = next_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer    <= '0;
      running  <= 1'b0;
      next_seq <= '0;
    end else begin
      if (!active) begin
        running <= 1'b0;
      end else if (cadence_restart) begin
        running <= 1'b1;
      end

      if (push || !running) begin
        timer <= IntervalWidth'(1);
      end else if (timer != '1) begin
        timer <= timer + 1'b1;
      end

      if (push) begin
        next_seq <= next_seq + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Reply check
  // ===========================================================================

  logic                    outstanding;
  logic                    outstanding_next;
  logic [LinkSeqWidth-1:0] outstanding_seq;
  logic [LinkSeqWidth-1:0] outstanding_seq_next;
  logic                    reply_good;
  logic                    abandon;

  assign reply_good = reply && outstanding && reply_seq == outstanding_seq &&
      !reply_count_saturated && !reply_hold_saturated && reply_net >= 0;
  assign abandon = push && outstanding && !reply_good;

  assign error = reply && !reply_good;
  assign error_detail = ErrDetailWidth'({reply_hold_saturated, reply_seq});

  always_comb begin
    outstanding_next     = outstanding;
    outstanding_seq_next = outstanding_seq;
    if (push) begin
      outstanding_next     = 1'b1;
      outstanding_seq_next = next_seq;
    end else if (reply_good || !active) begin
      outstanding_next = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding     <= 1'b0;
      outstanding_seq <= '0;
    end else begin
      outstanding     <= outstanding_next;
      outstanding_seq <= outstanding_seq_next;
    end
  end

  // ===========================================================================
  // Equal results
  // ===========================================================================

  result_t                  result;
  result_t                  previous;
  result_t                  taken;
  logic    [CountWidth-1:0] equal_count;
  logic    [CountWidth-1:0] next_count;
  logic    [CountWidth-1:0] count_goal;
  logic                     same_as_previous;

  assign result           = '{rtt: reply_rtt, r_up: reply_r_up, r_down: reply_r_down};
  assign same_as_previous = equal_count != '0 && !restart && result == previous;
  assign count_goal       = count_target == '0 ? CountWidth'(1) : count_target;

  always_comb begin
    next_count = CountWidth'(1);
    if (same_as_previous) begin
      next_count = equal_count == '1 ? equal_count : equal_count + 1'b1;
    end
  end

  assign take   = reply_good && measuring && next_count >= count_goal;
  assign differ = reply_good && !measuring && result != taken;

  // Differ of the next cycle
  // The lock uses it only for a follower that is LOCKED in the next cycle.
  // Such a follower is not measuring and takes no result in this cycle, so
  // the measuring flag and a new taken result are left out.
  result_t result_next;
  logic    reply_good_next;

  assign result_next = '{rtt: reply_rtt_next, r_up: reply_r_up_next, r_down: reply_r_down_next};
  assign reply_good_next = reply_next && outstanding_next &&
      reply_seq_next == outstanding_seq_next && !reply_count_saturated_next &&
      !reply_hold_saturated_next && reply_net_next >= 0;
  assign differ_next = reply_good_next && result_next != taken;

  // A restart clears the count ahead of a reply in its event cycle, which
  // then counts as the first result.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      equal_count <= '0;
      previous    <= '0;
    end else if (reply_good && measuring) begin
      equal_count <= next_count;
      previous    <= result;
    end else if (clear_count) begin
      equal_count <= '0;
    end else if (reply_good && differ) begin
      equal_count <= CountWidth'(1);
      previous    <= result;
    end else if (abandon) begin
      equal_count <= '0;
    end
  end

  // ===========================================================================
  // Delay
  // ===========================================================================

  // The trim is added when the delay is taken, so a TRIM write counts from the
  // next delay taken.
  logic [LinkDelayWidth-1:0] half_net;
  logic [LinkDelayWidth-1:0] new_delay;

  assign half_net  = LinkDelayWidth'(reply_net >>> 1);
  assign new_delay = half_net + LinkDelayWidth'(reply_r_up) + LinkDelayWidth'(trim);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delay        <= '0;
      delay_rtt    <= '0;
      delay_r_up   <= '0;
      delay_r_down <= '0;
      odd          <= 1'b0;
      taken        <= '0;
    end else if (take) begin
      delay        <= new_delay;
      delay_rtt    <= reply_rtt;
      delay_r_up   <= reply_r_up;
      delay_r_down <= reply_r_down;
      odd          <= reply_net[0];
      taken        <= result;
    end
  end

endmodule
