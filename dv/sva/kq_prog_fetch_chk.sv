// =============================================================================
// kq_prog_fetch_chk.sv : bound assertions for kq_prog_fetch
// =============================================================================

module kq_prog_fetch_chk
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // host port
    input logic                        host_valid,
    input logic                        host_write,
    input logic                        host_rmw,
    input logic [MemLineAddrWidth-1:0] host_line,
    input logic                        host_rsp_valid,
    input logic                        host_rsp_error,
    input logic [                 1:0] host_use,
    input logic [                 1:0] fetch_use,
    input logic [                 1:0] rmw_open,

    // words to decode
    input logic                     word_valid,
    input logic                     word_ready,
    input logic [   InstrWidth-1:0] word,
    input logic [ProgAddrWidth-1:0] word_addr,
    input logic                     word_past_end,

    // control
    input logic restart,
    input logic swap,
    input logic busy,
    input logic swap_ready,
    input logic bank_write,
    input logic active_bank,
    input logic armed,

    // line buffer
    input logic [1:0] slot_valid,
    input logic       head,
    input logic       tail,
    input logic [1:0] word_index,
    input logic       read_pending,
    input logic       fill
);

  localparam int Banks = 2;
  localparam int Slots = 2;
  localparam int StreamWidth = ProgAddrWidth + 1;
  localparam int RmwLimit = 8;

  logic                   transfer;
  logic                   host_bank;
  logic                   host_locked;
  logic [StreamWidth-1:0] expected;
  logic                   finished;
  int                     open_reads  [Banks];
  logic [      Banks-1:0] rmw_seen;

  assign transfer = word_valid && word_ready && !restart;
  assign host_bank = host_line[ProgLineAddrWidth];
  assign host_locked = (host_bank == active_bank) ? busy : armed;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Macro port sharing
  // ===========================================================================

  a_port_conflict :
  assert property ((host_use & fetch_use) == '0)
  else $error("kq_prog_fetch_chk: fetch and host on one macro in one cycle");

  a_fetch_while_idle :
  assert property (fetch_use != '0 |-> busy || restart)
  else $error("kq_prog_fetch_chk: fetch read while the channel is not busy");

  a_fetch_during_rmw :
  assert property ((fetch_use & rmw_open) == '0)
  else $error("kq_prog_fetch_chk: fetch read inside an open read-modify-write");

  // ===========================================================================
  // Host access rules
  // ===========================================================================

  a_rsp_latency :
  assert property (host_valid |-> ##MemRspLatency host_rsp_valid)
  else $error("kq_prog_fetch_chk: response missing two cycles after a request");

  a_rsp_unrequested :
  assert property (host_rsp_valid |-> $past(host_valid, MemRspLatency))
  else $error("kq_prog_fetch_chk: response without a request");

  // The checker keeps its own count of accepted read-modify-write reads.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reads <= '{default: 0};
    end else if (host_valid && host_rmw) begin
      if (!host_write && !host_locked) begin
        open_reads[host_bank] <= open_reads[host_bank] + 1;
      end else if (host_write && rmw_seen[host_bank]) begin
        open_reads[host_bank] <= open_reads[host_bank] - 1;
      end
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_open
    assign rmw_seen[bank] = (open_reads[bank] != 0);
  end

  a_rmw_open :
  assert property (rmw_open == rmw_seen)
  else $error("kq_prog_fetch_chk: open read-modify-write flags disagree");

  a_rmw_depth :
  assert property (open_reads[0] < RmwLimit && open_reads[1] < RmwLimit)
  else $error("kq_prog_fetch_chk: more open read-modify-writes than counted");

  a_locked_refused :
  assert property (host_valid && host_locked && !(host_write && host_rmw && rmw_seen[host_bank])
                   |-> ##MemRspLatency host_rsp_error)
  else $error("kq_prog_fetch_chk: access to a locked bank accepted");

  a_open_accepted :
  assert property (host_valid && !host_locked |-> ##MemRspLatency !host_rsp_error)
  else $error("kq_prog_fetch_chk: access to an open bank refused");

  a_rmw_drains :
  assert property (host_valid && host_write && host_rmw && rmw_seen[host_bank] |->
                   ##MemRspLatency !host_rsp_error)
  else $error("kq_prog_fetch_chk: second half of an accepted read-modify-write refused");

  // ===========================================================================
  // Bank select and swap
  // ===========================================================================

  a_swap_not_ready :
  assert property (restart && swap |-> swap_ready)
  else $error("kq_prog_fetch_chk: swap taken while the arm was not ready");

  a_ready_without_arm :
  assert property (swap_ready |-> armed)
  else $error("kq_prog_fetch_chk: swap ready without an arm");

  a_bank_while_busy :
  assert property (busy && !(restart && swap) |=> active_bank == $past(active_bank))
  else $error("kq_prog_fetch_chk: active bank changed while busy");

  a_bank_write_while_busy :
  assert property (bank_write |-> !busy && !armed)
  else $error("kq_prog_fetch_chk: bank select written while busy or armed");

  a_swap_toggles :
  assert property (restart && swap |=> active_bank != $past(active_bank))
  else $error("kq_prog_fetch_chk: swap did not toggle the active bank");

  // ===========================================================================
  // Word stream
  // ===========================================================================

  a_word_held :
  assert property (word_valid && !word_ready && !restart ##1 !restart |-> word_valid && $stable(
      word
  ) && $stable(
      word_addr
  ) && $stable(
      word_past_end
  ))
  else $error("kq_prog_fetch_chk: word dropped or changed before it was taken");

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      expected <= '0;
      finished <= 1'b0;
    end else if (transfer) begin
      expected <= expected + 1'b1;
      finished <= word_past_end;
    end
  end

  a_addr_sequence :
  assert property (transfer |-> {word_past_end, word_addr} == expected)
  else $error("kq_prog_fetch_chk: word %0d after a restart has address %0d", expected, word_addr);

  a_after_end :
  assert property (finished && !restart |-> !word_valid)
  else $error("kq_prog_fetch_chk: word offered after the past-end marker");

  // ===========================================================================
  // Line buffer
  // ===========================================================================

  a_fill_free :
  assert property (fill |-> !slot_valid[tail])
  else $error("kq_prog_fetch_chk: line written over a held line");

  a_held_bound :
  assert property (int'(slot_valid[0]) + int'(slot_valid[1]) + int'(read_pending) <= Slots)
  else $error("kq_prog_fetch_chk: more lines in flight than slots");

  a_bypass_first_word :
  assert property (!slot_valid[head] && read_pending |-> word_index == '0)
  else $error("kq_prog_fetch_chk: bypass word is not the first of its line");

  a_known :
  assert property (!$isunknown({word_valid, swap_ready, active_bank, armed, host_rsp_valid}))
  else $error("kq_prog_fetch_chk: unknown control output");

  // ===========================================================================
  // Locked banks at the macro
  // ===========================================================================

  // Only the write half of a read accepted before the lock may pass.
  a_shadow_bank_locked :
  assert property (armed && host_use[!active_bank] |->
                   host_write && host_rmw && rmw_seen[!active_bank])
  else $error("kq_prog_fetch_chk: new host access reached the armed shadow bank");

  a_active_bank_locked :
  assert property (busy && host_use[active_bank] |->
                   host_write && host_rmw && rmw_seen[active_bank])
  else $error("kq_prog_fetch_chk: new host access reached the active bank while busy");

endmodule

bind kq_prog_fetch kq_prog_fetch_chk u_kq_prog_fetch_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .host_valid    (host.valid),
    .host_write    (host.write),
    .host_rmw      (host.rmw),
    .host_line     (host.line),
    .host_rsp_valid(host.rsp_valid),
    .host_rsp_error(host.rsp_error),
    .host_use      (host_use),
    .fetch_use     (fetch_use),
    .rmw_open      (rmw_open),
    .word_valid    (word_valid),
    .word_ready    (word_ready),
    .word          (word),
    .word_addr     (word_addr),
    .word_past_end (word_past_end),
    .restart       (restart),
    .swap          (swap),
    .busy          (busy),
    .swap_ready    (swap_ready),
    .bank_write    (bank_write),
    .active_bank   (active_bank),
    .armed         (armed),
    .slot_valid    (slot_valid),
    .head          (head),
    .tail          (tail),
    .word_index    (word_index),
    .read_pending  (read_pending),
    .fill          (fill)
);
