// =============================================================================
// kq_link_regs.sv : chip link register block
// =============================================================================

module kq_link_regs
  import kq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    kq_reg_if.slave regs,

    // settings, from cycle C + L_REG
    output logic                                        follower,
    output logic                                        stop_enable,
    output logic signed [            LinkTrimWidth-1:0] trim,
    output logic        [LinkTrigLatencyValueWidth-1:0] trig_latency,
    output logic        [   LinkIntervalValueWidth-1:0] beacon_interval,
    output logic        [   LinkIntervalValueWidth-1:0] beacon_timeout,
    output logic        [   LinkIntervalValueWidth-1:0] echo_interval,
    output logic        [  LinkEchoCountValueWidth-1:0] echo_count,

    // commands, one cycle in C + L_REG
    output logic                   restart,
    output logic                   trigger,
    output logic [NumTriggers-1:0] trigger_lines,
    output logic                   beacon_interval_written,
    output logic                   echo_interval_written,

    // role, restart and timeout of the next cycle
    output logic                              follower_next,
    output logic                              restart_next,
    output logic [LinkIntervalValueWidth-1:0] beacon_timeout_next,

    // status
    input link_state_e                             state,
    input logic                                    odd,
    input logic                                    up_valid,
    input logic                                    down_valid,
    input logic        [LinkStatusEventsWidth-1:0] events,
    input logic        [         LinkSeqWidth-1:0] sequence_number,
    input logic        [       LinkDelayWidth-1:0] delay,
    input logic        [       LinkDelayWidth-1:0] delay_rtt,
    input logic        [   LinkRxLatencyWidth-1:0] delay_r_up,
    input logic        [   LinkRxLatencyWidth-1:0] delay_r_down,
    input logic                                    crc_error_up,
    input logic                                    crc_error_down,
    input logic        [                      1:0] drops
);

  localparam logic [5:0] WordCtrl = RegLinkCtrl[7:2];
  localparam logic [5:0] WordCmd = RegLinkCmd[7:2];
  localparam logic [5:0] WordTrigger = RegLinkTrigger[7:2];
  localparam logic [5:0] WordStatus = RegLinkStatus[7:2];
  localparam logic [5:0] WordDelay = RegLinkDelay[7:2];
  localparam logic [5:0] WordRxLatency = RegLinkRxLatency[7:2];
  localparam logic [5:0] WordTrim = RegLinkTrim[7:2];
  localparam logic [5:0] WordTrigLatency = RegLinkTrigLatency[7:2];
  localparam logic [5:0] WordBeaconInterval = RegLinkBeaconInterval[7:2];
  localparam logic [5:0] WordBeaconTimeout = RegLinkBeaconTimeout[7:2];
  localparam logic [5:0] WordEchoInterval = RegLinkEchoInterval[7:2];
  localparam logic [5:0] WordEchoCount = RegLinkEchoCount[7:2];
  localparam logic [5:0] WordCrcErrors = RegLinkCrcErrors[7:2];
  localparam logic [5:0] WordDrops = RegLinkDrops[7:2];

  localparam int CrcCountWidth = LinkCrcErrorsUpWidth;
  localparam int IntervalWidth = LinkIntervalValueWidth;

  typedef logic [IntervalWidth-1:0] interval_t;

  // ===========================================================================
  // Request decode, cycle C + 1
  // ===========================================================================

  logic      [              5:0] word;
  logic                          read_request;
  logic                          write_request;
  logic                          decoded;
  logic                          refused;
  logic      [ RegDataWidth-1:0] read_value;
  interval_t                     write_interval;
  logic      [ RegDataWidth-1:0] drop_count;
  logic      [CrcCountWidth-1:0] crc_count_up;
  logic      [CrcCountWidth-1:0] crc_count_down;

  logic                          unused_bus;
  assign unused_bus     = ^{regs.addr, regs.wstrb};

  assign word           = regs.addr[7:2];
  assign read_request   = regs.valid && !regs.write;
  assign write_request  = regs.valid && regs.write;
  assign write_interval = regs.wdata[LinkIntervalValueLsb+:IntervalWidth];

  always_comb begin
    decoded = regs.valid;
    refused = 1'b0;
    case (word)
      WordCtrl, WordCmd, WordTrigger, WordStatus, WordDelay, WordRxLatency, WordTrim,
          WordEchoCount, WordCrcErrors, WordDrops:
      ;
      WordTrigLatency:
      refused = write_request &&
          (regs.wdata[LinkTrigLatencyValueLsb+:LinkTrigLatencyValueWidth] <
           LinkTrigLatencyValueWidth'(LLinkMin));
      WordBeaconInterval:
      refused = write_request && write_interval != '0 && write_interval < interval_t'(LinkIntervalMin);
      WordBeaconTimeout: refused = write_request && write_interval == '0;
      WordEchoInterval: refused = write_request && write_interval < interval_t'(LinkIntervalMin);
      default: decoded = 1'b0;
    endcase
  end

  always_comb begin
    read_value = '0;
    case (word)
      WordCtrl: begin
        read_value[LinkCtrlFollowerLsb] = follower;
        read_value[LinkCtrlStopLsb]     = stop_enable;
      end
      WordStatus: begin
        read_value[LinkStatusStateLsb+:LinkStatusStateWidth]   = state;
        read_value[LinkStatusOddLsb]                           = odd;
        read_value[LinkStatusUpValidLsb]                       = up_valid;
        read_value[LinkStatusDownValidLsb]                     = down_valid;
        read_value[LinkStatusEventsLsb+:LinkStatusEventsWidth] = events;
        read_value[LinkStatusSeqLsb+:LinkStatusSeqWidth]       = sequence_number;
      end
      WordDelay: begin
        read_value[LinkDelayValueLsb+:LinkDelayValueWidth] = delay;
        read_value[LinkDelayRttLsb+:LinkDelayRttWidth]     = delay_rtt;
      end
      WordRxLatency: begin
        read_value[LinkRxLatencyUpLsb+:LinkRxLatencyUpWidth]     = delay_r_up;
        read_value[LinkRxLatencyDownLsb+:LinkRxLatencyDownWidth] = delay_r_down;
      end
      WordTrim: read_value[LinkTrimValueLsb+:LinkTrimValueWidth] = trim;
      WordTrigLatency:
      read_value[LinkTrigLatencyValueLsb+:LinkTrigLatencyValueWidth] = trig_latency;
      WordBeaconInterval: read_value[LinkIntervalValueLsb+:IntervalWidth] = beacon_interval;
      WordBeaconTimeout: read_value[LinkIntervalValueLsb+:IntervalWidth] = beacon_timeout;
      WordEchoInterval: read_value[LinkIntervalValueLsb+:IntervalWidth] = echo_interval;
      WordEchoCount: read_value[LinkEchoCountValueLsb+:LinkEchoCountValueWidth] = echo_count;
      WordCrcErrors: begin
        read_value[LinkCrcErrorsUpLsb+:LinkCrcErrorsUpWidth]     = crc_count_up;
        read_value[LinkCrcErrorsDownLsb+:LinkCrcErrorsDownWidth] = crc_count_down;
      end
      WordDrops: read_value = drop_count;
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.ack        <= 1'b0;
      regs.error      <= 1'b0;
      regs.error_code <= ERR_NONE;
      regs.rdata      <= '0;
    end else begin
      regs.ack        <= decoded;
      regs.error      <= decoded && refused;
      regs.error_code <= (decoded && refused) ? ERR_REG_VALUE : ERR_NONE;
      regs.rdata      <= (decoded && read_request) ? read_value : '0;
    end
  end

  // ===========================================================================
  // Write stage, cycle C + 2
  // ===========================================================================

  logic                    apply;
  logic [             5:0] apply_word;
  logic [RegDataWidth-1:0] apply_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply <= 1'b0;
    end else begin
      apply <= write_request && decoded && !refused;
    end
  end

  always_ff @(posedge clk) begin
    if (write_request) begin
      apply_word <= word;
      apply_data <= regs.wdata;
    end
  end

  // ===========================================================================
  // Settings and commands, visible in cycle C + 3
  // ===========================================================================

  logic apply_ctrl;
  logic apply_cmd;
  logic new_follower;

  assign apply_ctrl = apply && apply_word == WordCtrl;
  assign apply_cmd = apply && apply_word == WordCmd;
  assign new_follower = apply_data[LinkCtrlFollowerLsb];

  assign follower_next = apply_ctrl ? new_follower : follower;
  assign restart_next = (apply_cmd && apply_data[LinkCmdRestartLsb]) ||
      (apply_ctrl && new_follower != follower);
  assign beacon_timeout_next = (apply && apply_word == WordBeaconTimeout) ?
      apply_data[LinkIntervalValueLsb+:IntervalWidth] : beacon_timeout;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      follower                <= 1'b0;
      stop_enable             <= 1'b0;
      trim                    <= '0;
      trig_latency            <= LinkTrigLatencyValueWidth'(LinkTrigLatencyReset);
      beacon_interval         <= interval_t'(LinkBeaconIntervalReset);
      beacon_timeout          <= interval_t'(LinkBeaconTimeoutReset);
      echo_interval           <= interval_t'(LinkEchoIntervalReset);
      echo_count              <= LinkEchoCountValueWidth'(LinkEchoCountReset);
      restart                 <= 1'b0;
      trigger                 <= 1'b0;
      trigger_lines           <= '0;
      beacon_interval_written <= 1'b0;
      echo_interval_written   <= 1'b0;
    end else begin
      follower                <= follower_next;
      restart                 <= restart_next;
      beacon_timeout          <= beacon_timeout_next;
      trigger                 <= apply && apply_word == WordTrigger;
      trigger_lines           <= apply_data[LinkTriggerLinesLsb+:LinkTriggerLinesWidth];
      beacon_interval_written <= apply && apply_word == WordBeaconInterval;
      echo_interval_written   <= apply && apply_word == WordEchoInterval;

      if (apply_ctrl) begin
        stop_enable <= apply_data[LinkCtrlStopLsb];
      end
      if (apply && apply_word == WordTrim) begin
        trim <= apply_data[LinkTrimValueLsb+:LinkTrimValueWidth];
      end
      if (apply && apply_word == WordTrigLatency) begin
        trig_latency <= apply_data[LinkTrigLatencyValueLsb+:LinkTrigLatencyValueWidth];
      end
      if (apply && apply_word == WordBeaconInterval) begin
        beacon_interval <= apply_data[LinkIntervalValueLsb+:IntervalWidth];
      end
      if (apply && apply_word == WordEchoInterval) begin
        echo_interval <= apply_data[LinkIntervalValueLsb+:IntervalWidth];
      end
      if (apply && apply_word == WordEchoCount) begin
        echo_count <= apply_data[LinkEchoCountValueLsb+:LinkEchoCountValueWidth];
      end
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  // A clear and an event in one cycle leave the event counted.
  logic clear_crc;
  logic clear_drops;

  assign clear_crc   = apply && apply_word == WordCrcErrors;
  assign clear_drops = apply && apply_word == WordDrops;

  function automatic logic [CrcCountWidth-1:0] count_crc(logic [CrcCountWidth-1:0] count,
                                                         logic clear, logic increment);
    logic [CrcCountWidth-1:0] base;
    base = clear ? '0 : count;
    return (increment && base != '1) ? base + 1'b1 : base;
  endfunction

  logic [RegDataWidth:0] drop_sum;

  assign drop_sum = {1'b0, clear_drops ? '0 : drop_count} + (RegDataWidth + 1)'(drops);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc_count_up   <= '0;
      crc_count_down <= '0;
      drop_count     <= '0;
    end else begin
      crc_count_up   <= count_crc(crc_count_up, clear_crc, crc_error_up);
      crc_count_down <= count_crc(crc_count_down, clear_crc, crc_error_down);
      drop_count     <= drop_sum[RegDataWidth] ? '1 : drop_sum[RegDataWidth-1:0];
    end
  end

endmodule
