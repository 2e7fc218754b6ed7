// =============================================================================
// kq_errlog_formal.sv : record or drop proof of kq_errlog
// =============================================================================

module kq_errlog_formal
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [          NumChannels-1:0] channel_event,
    input logic                             timebase_event,
    input logic [          NumTriggers-1:0] trigger_event,
    input logic                             host_reg_event,
    input logic                             host_mem_event,
    input logic [            NumInputs-1:0] readout_event,
    input logic [NumChannels+NumInputs-1:0] meas_event,
    input logic                             capture_event,
    input logic [         NumLinkLanes-1:0] link_event,
    input logic                             host_valid,
    input logic                             host_write,
    input logic [                      2:0] host_word,
    input logic [                      1:0] host_byte,
    input logic [         RegDataWidth-1:0] host_wdata
);

  localparam int NumMeasLanes = NumChannels + NumInputs;
  localparam int NumLanes = NumChannels + 1 + NumTriggers + 2 + NumInputs + NumMeasLanes + 1 +
      NumLinkLanes;
  localparam int TallyWidth = 4;
  localparam int TotalWidth = 6;
  localparam int LogDepth = 16;
  localparam int InfoValidBit = 31;

  typedef logic [TallyWidth-1:0] tally_t;
  typedef logic [TotalWidth-1:0] total_t;

  logic  irq_o;
  time_t now;

  kq_err_if channels[NumChannels] ();
  kq_err_if timebase ();
  kq_err_if triggers[NumTriggers] ();
  kq_err_if host_reg ();
  kq_err_if host_mem ();
  kq_err_if readout[NumInputs] ();
  kq_err_if meas[NumMeasLanes] ();
  kq_err_if capture ();
  kq_err_if link[NumLinkLanes] ();
  kq_reg_if regs ();
  kq_run_if run ();

  // ===========================================================================
  // Sources
  // ===========================================================================

  for (genvar c = 0; c < NumChannels; c++) begin : g_channel
    assign channels[c].valid  = channel_event[c];
    assign channels[c].code   = ERR_ILLEGAL_OPCODE;
    assign channels[c].detail = '0;
  end

  for (genvar n = 0; n < NumTriggers; n++) begin : g_trigger
    assign triggers[n].valid  = trigger_event[n];
    assign triggers[n].code   = ERR_TRIGGER_GLITCH;
    assign triggers[n].detail = '0;
  end

  for (genvar i = 0; i < NumInputs; i++) begin : g_readout
    assign readout[i].valid  = readout_event[i];
    assign readout[i].code   = ERR_RO_CLEAR_IN_WINDOW;
    assign readout[i].detail = '0;
  end

  for (genvar m = 0; m < NumMeasLanes; m++) begin : g_meas
    assign meas[m].valid  = meas_event[m];
    assign meas[m].code   = ERR_STALE_RESULT;
    assign meas[m].detail = '0;
  end

  for (genvar k = 0; k < NumLinkLanes; k++) begin : g_link
    assign link[k].valid  = link_event[k];
    assign link[k].code   = ERR_LINK_CRC;
    assign link[k].detail = '0;
  end

  assign timebase.valid  = timebase_event;
  assign timebase.code   = ERR_START_TIME;
  assign timebase.detail = '0;
  assign host_reg.valid  = host_reg_event;
  assign host_reg.code   = ERR_REG_LOCKED;
  assign host_reg.detail = '0;
  assign host_mem.valid  = host_mem_event;
  assign host_mem.code   = ERR_MEM_LOCKED;
  assign host_mem.detail = '0;
  assign capture.valid   = capture_event;
  assign capture.code    = ERR_CAPTURE_WRITE;
  assign capture.detail  = '0;

  // host reads and writes of every log register
  assign regs.valid      = host_valid;
  assign regs.write      = host_write;
  assign regs.addr       = RegAddrWidth'({host_word, host_byte});
  assign regs.wdata      = host_wdata;
  assign regs.wstrb      = '1;

  assign run.busy        = '0;
  assign run.halted      = '0;
  assign run.done        = '0;
  assign run.stopped     = '0;
  assign now             = '0;

  kq_errlog u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .now              (now),
      .channels         (channels),
      .timebase         (timebase),
      .triggers         (triggers),
      .host_reg         (host_reg),
      .host_mem         (host_mem),
      .readout          (readout),
      .meas             (meas),
      .capture          (capture),
      .link             (link),
      .regs             (regs),
      .run              (run),
      .capture_threshold(1'b0),
      .capture_overflow (1'b0),
      .capture_error    (1'b0),
      .irq_o            (irq_o)
  );

  // ===========================================================================
  // Tallies
  // ===========================================================================

  // Each lane tallies its events, its records and its drops modulo 16, and
  // an event still held in the slot or on its way to the counter is added
  // back.
  logic   [    NumLanes-1:0] event_lanes;
  tally_t                    events         [NumLanes];
  tally_t                    records        [NumLanes];
  tally_t                    drops_seen     [NumLanes];
  logic   [RegDataWidth-1:0] drops_expected;
  logic   [RegDataWidth-1:0] drops_added;
  logic                      info_read;
  logic                      info_answer;
  logic                      drops_clear;
  logic                      record_seen;
  total_t                    pushes;
  total_t                    records_read;
  total_t                    drops_total;
  total_t                    drops_cleared;
  logic                      saturated;

  assign event_lanes = {
    link_event,
    capture_event,
    meas_event,
    readout_event,
    host_mem_event,
    host_reg_event,
    trigger_event,
    timebase_event,
    channel_event
  };

  assign info_read = host_valid && !host_write && regs.addr[7:2] == RegLogInfo[7:2];
  assign drops_clear = host_valid && host_write && regs.addr[7:2] == RegLogDrops[7:2];
  assign record_seen = info_answer && regs.ack && regs.rdata[InfoValidBit];

  always_comb begin
    drops_added = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      drops_added += RegDataWidth'(u_dut.drop_last[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drops_expected <= '0;
      info_answer    <= 1'b0;
      pushes         <= '0;
      records_read   <= '0;
      drops_total    <= '0;
      drops_cleared  <= '0;
      saturated      <= 1'b0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        events[lane]     <= '0;
        records[lane]    <= '0;
        drops_seen[lane] <= '0;
      end
    end else begin
      drops_expected <= (drops_clear ? '0 : u_dut.drops) + drops_added;
      info_answer    <= info_read;
      pushes         <= pushes + total_t'(u_dut.log_push);
      records_read   <= records_read + total_t'(record_seen);
      drops_total    <= drops_total + total_t'(drops_added);
      drops_cleared  <= drops_cleared + (drops_clear ? total_t'(u_dut.drops) : '0);
      saturated      <= saturated || u_dut.drops == '1;
      for (int lane = 0; lane < NumLanes; lane++) begin
        events[lane]     <= events[lane] + tally_t'(event_lanes[lane]);
        records[lane]    <= records[lane] + tally_t'(u_dut.log_push && u_dut.grant[lane]);
        drops_seen[lane] <= drops_seen[lane] + tally_t'(u_dut.drop_last[lane]);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic was_running;

  always_ff @(posedge clk) begin
    was_running <= rst_n;
  end

  always_comb begin
    if (rst_n) begin
      // every event is a record, a counted drop or still on its way
      for (int lane = 0; lane < NumLanes; lane++) begin
        assert (events[lane] == records[lane] + drops_seen[lane] +
                tally_t'(u_dut.occupied[lane]) + tally_t'(u_dut.drop_last[lane]));
      end

      // the counter adds every drop until it saturates, also beside a clear
      if (was_running && u_dut.drops != '1) begin
        assert (u_dut.drops == drops_expected);
      end

      // log occupancy, which strengthens the induction
      assert (u_dut.log_count <= LogDepth);
      assert (u_dut.log_full == (u_dut.log_count == LogDepth));
      assert (u_dut.log_empty == (u_dut.log_count == '0));

      // Seen from the host, every record is read or still in the log, and
      // every drop is in LOG_DROPS or was cleared from it.
      assert (pushes == records_read + total_t'(record_seen) + total_t'(u_dut.log_count));
      if (!saturated && u_dut.drops != '1) begin
        assert (drops_total == total_t'(u_dut.drops) + drops_cleared);
      end
    end
  end

  // ===========================================================================
  // Cover
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (u_dut.drops == RegDataWidth'(2) && records[0] == tally_t'(2));
      cover (u_dut.log_full && info_read);
      cover (drops_clear && u_dut.drops == RegDataWidth'(2) && u_dut.drop_last != '0);
      cover (record_seen && drops_cleared == total_t'(3));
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
