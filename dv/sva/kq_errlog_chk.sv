// =============================================================================
// kq_errlog_chk.sv : bound assertions for kq_errlog
// =============================================================================

module kq_errlog_chk
  import kq_pkg::*;
#(
    parameter int NumLanes = 2 * NumChannels + NumTriggers + 2 * NumInputs + 4 + NumLinkLanes
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [    NumLanes-1:0] event_valid,
    input logic [    NumLanes-1:0] occupied,
    input logic [    NumLanes-1:0] take,
    input logic [    NumLanes-1:0] drop,
    input logic [    NumLanes-1:0] grant,
    input logic [    NumLanes-1:0] drop_last,
    input logic                    log_push,
    input logic [             4:0] push_source,
    input logic                    log_full,
    input logic                    log_pop,
    input logic                    log_empty,
    input logic                    drops_clear,
    input logic [RegDataWidth-1:0] drops,
    input logic [             4:0] log_count,
    input logic                    reg_valid,
    input logic                    reg_write,
    input logic [             5:0] reg_word,
    input logic                    reg_ack,
    input logic                    reg_rdata_valid
);

  localparam logic [RegDataWidth-1:0] DropsMax = '1;
  localparam int DropsAddWidth = $clog2(NumLanes + 1);
  localparam int LaneLink = NumLanes - NumLinkLanes;

  logic [DropsAddWidth-1:0] drop_count;
  logic [   RegDataWidth:0] drops_sum;
  logic [ RegDataWidth-1:0] drops_next;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Log FIFO
  // ===========================================================================

  a_push_full :
  assert property (log_push && log_full |-> log_pop)
  else $error("kq_errlog_chk: log pushed while full without a pop");

  a_pop_empty :
  assert property (log_pop |-> !log_empty)
  else $error("kq_errlog_chk: log popped while empty");

  // ===========================================================================
  // Slots and arbiter
  // ===========================================================================

  a_grant_onehot :
  assert property ($onehot0(grant))
  else $error("kq_errlog_chk: several slots granted");

  a_grant_occupied :
  assert property ((grant & ~occupied) == '0)
  else $error("kq_errlog_chk: empty slot granted");

  a_grant_when_pending :
  assert property (occupied != '0 && (!log_full || log_pop) |-> grant != '0)
  else $error("kq_errlog_chk: pending slot not drained");

  a_event_accounted :
  assert property ((event_valid & ~(take ^ drop)) == '0)
  else $error("kq_errlog_chk: event neither slotted nor dropped");

  a_take_only_events :
  assert property (((take | drop) & ~event_valid) == '0)
  else $error("kq_errlog_chk: slot taken or drop counted without an event");

  a_slot_kept :
  assert property (1'b1 |=> ($past(occupied & ~grant) & ~occupied) == '0)
  else $error("kq_errlog_chk: pending record lost without a grant");

  a_drop_registered :
  assert property (1'b1 |=> drop_last == $past(drop))
  else $error("kq_errlog_chk: drop not passed to the counter");

  // ===========================================================================
  // Drop counter
  // ===========================================================================

  assign drop_count = DropsAddWidth'($countones(drop_last));
  assign drops_sum  = (drops_clear ? '0 : {1'b0, drops}) + (RegDataWidth + 1)'(drop_count);
  assign drops_next = drops_sum[RegDataWidth] ? DropsMax : drops_sum[RegDataWidth-1:0];

  a_drops_counted :
  assert property (1'b1 |=> drops == $past(drops_next))
  else $error("kq_errlog_chk: drop counter %0d, expected %0d", drops, $past(drops_next));

  // ===========================================================================
  // Lane tallies
  // ===========================================================================

  // Every event of a lane is a record, a drop on its way to the counter or
  // still held in the slot. The tallies wrap at 16, as only their balance
  // matters.
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_tally
    logic [3:0] events;
    logic [3:0] records;
    logic [3:0] drops_seen;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        events     <= '0;
        records    <= '0;
        drops_seen <= '0;
      end else begin
        events     <= events + 4'(event_valid[lane]);
        records    <= records + 4'(log_push && grant[lane]);
        drops_seen <= drops_seen + 4'(drop_last[lane]);
      end
    end

    a_lane_balance :
    assert property (events == records + drops_seen + 4'(occupied[lane]) + 4'(drop_last[lane]))
    else $error("kq_errlog_chk: lane %0d lost an event", lane);
  end

  // ===========================================================================
  // Host view
  // ===========================================================================

  // Every record pushed is read through LOG_INFO or still held, and every
  // drop is in LOG_DROPS or was cleared from it. The tallies wrap at 64.
  logic       info_read;
  logic       host_clear;
  logic       info_answer;
  logic       record_seen;
  logic       saturated;
  logic [5:0] pushes;
  logic [5:0] records_read;
  logic [5:0] drops_total;
  logic [5:0] drops_cleared;

  assign info_read   = reg_valid && !reg_write && reg_word == RegLogInfo[7:2];
  assign host_clear  = reg_valid && reg_write && reg_word == RegLogDrops[7:2];
  assign record_seen = info_answer && reg_ack && reg_rdata_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      info_answer   <= 1'b0;
      saturated     <= 1'b0;
      pushes        <= '0;
      records_read  <= '0;
      drops_total   <= '0;
      drops_cleared <= '0;
    end else begin
      info_answer   <= info_read;
      saturated     <= saturated || drops == DropsMax;
      pushes        <= pushes + 6'(log_push);
      records_read  <= records_read + 6'(record_seen);
      drops_total   <= drops_total + 6'(drop_count);
      drops_cleared <= drops_cleared + (host_clear ? drops[5:0] : '0);
    end
  end

  a_records_read :
  assert property (pushes == records_read + 6'(record_seen) + 6'(log_count))
  else
    $error(
        "kq_errlog_chk: %0d records pushed, %0d read, %0d held",
        pushes,
        records_read + 6'(record_seen),
        log_count
    );

  a_drops_shown :
  assert property (!saturated && drops != DropsMax |-> drops_total == drops[5:0] + drops_cleared)
  else $error("kq_errlog_chk: drop counter lost a drop beside a clear");

  // ===========================================================================
  // Link lanes
  // ===========================================================================

  logic link_grant;

  assign link_grant = (grant >> LaneLink) != '0;

  a_link_source :
  assert property (log_push |-> link_grant == (push_source == SRC_LINK))
  else $error("kq_errlog_chk: record of source %0d from grant %b", push_source, grant);

endmodule

bind kq_errlog kq_errlog_chk #(
    .NumLanes(NumLanes)
) u_kq_errlog_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .event_valid    (event_valid),
    .occupied       (occupied),
    .take           (take),
    .drop           (drop),
    .grant          (grant),
    .drop_last      (drop_last),
    .log_push       (log_push),
    .push_source    (log_push_data.source),
    .log_full       (log_full),
    .log_pop        (log_pop),
    .log_empty      (log_empty),
    .drops_clear    (drops_clear),
    .drops          (drops),
    .log_count      (log_count),
    .reg_valid      (regs.valid),
    .reg_write      (regs.write),
    .reg_word       (regs.addr[7:2]),
    .reg_ack        (regs.ack),
    .reg_rdata_valid(regs.rdata[31])
);
