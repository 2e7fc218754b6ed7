// =============================================================================
// kq_ro_regs.sv : readout input register window
// =============================================================================

module kq_ro_regs
  import kq_pkg::*;
  import kq_ro_pkg::*;
(
    input logic clk,
    input logic rst_n,

    kq_reg_if.slave regs,

    // input state
    input logic busy,
    input logic committed,
    input logic in_reset,

    // settings
    output logic                         charge_mode,
    output logic                         update_mode,
    output logic                         update_next,
    output logic      [RoDelayWidth-1:0] ro_delay,
    output phase_t                       nco_step,
    output phase_t                       nco_step_x6,
    output phase_t                       nco_step_x7,
    output disc_set_t                    sets       [NumDiscSets],

    // readout reset command, seen in C+2
    output logic readout_reset
);

  // ===========================================================================
  // Field positions
  // ===========================================================================

  localparam int ModeChargeBit = 0;
  localparam int ModeUpdateBit = 1;

  localparam int StatusBusyBit = 0;
  localparam int StatusUpdateBit = 1;
  localparam int StatusResetBit = 2;

  localparam int CmdResetBit = 0;

  localparam int RotationSineLsb = 16;
  localparam int ShiftOutLsb = 8;
  localparam int ChargePolarityBit = 8;
  localparam int ChargeDwellLsb = 16;

  localparam int OffsetLsb = 2;
  localparam int OffsetMsb = 7;
  localparam int SetWordMsb = 4;
  localparam int SetIndexLsb = $clog2(RegRoSetSpan);

  typedef logic [OffsetMsb-OffsetLsb:0] offset_t;

  localparam offset_t OffsetMode = RegRoMode[OffsetMsb:OffsetLsb];
  localparam offset_t OffsetDelay = RegRoDelay[OffsetMsb:OffsetLsb];
  localparam offset_t OffsetNcoFreq = RegRoNcoFreq[OffsetMsb:OffsetLsb];
  localparam offset_t OffsetStatus = RegRoStatus[OffsetMsb:OffsetLsb];
  localparam offset_t OffsetCmd = RegRoCmd[OffsetMsb:OffsetLsb];

  localparam int SetFirst = int'(RegRoSetBase) >> SetIndexLsb;
  localparam int SetLast = SetFirst + NumDiscSets - 1;

  offset_t                    offset;
  logic                       in_set_area;
  logic    [DiscSetWidth-1:0] set_index;
  logic    [             2:0] set_word;
  logic                       set_decoded;
  logic                       decoded;
  logic                       setting;
  logic                       bad_value;
  logic                       locked;
  logic                       refused;
  logic                       write_ok;
  logic                       mode_write;
  logic                       cmd_write;
  logic                       freq_write;
  logic    [RegDataWidth-1:0] read_value;
  logic    [RegDataWidth-1:0] set_value;

  // Window matching is done by the crossbar and WSTRB errors by the host port.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       unused_bus;
  assign unused_bus = ^{regs.addr[RegAddrWidth-1:OffsetMsb+1], regs.addr[OffsetLsb-1:0],
                        regs.wstrb};
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Decode and locks
  // ===========================================================================

  assign offset = regs.addr[OffsetMsb:OffsetLsb];
  assign set_index = DiscSetWidth'(int'(regs.addr[OffsetMsb:SetIndexLsb]) - SetFirst);
  assign set_word = regs.addr[SetWordMsb:OffsetLsb];
  assign in_set_area = (int'(regs.addr[OffsetMsb:SetIndexLsb]) >= SetFirst) &&
      (int'(regs.addr[OffsetMsb:SetIndexLsb]) <= SetLast);

  always_comb begin
    case (set_word)
      SetRotation, SetThreshold, SetShift, SetWeight, SetCharge: set_decoded = in_set_area;
      default: set_decoded = 1'b0;
    endcase
  end

  always_comb begin
    case (offset)
      OffsetMode, OffsetDelay, OffsetNcoFreq, OffsetStatus, OffsetCmd: decoded = regs.valid;
      default: decoded = regs.valid && set_decoded;
    endcase
  end

  always_comb begin
    case (offset)
      OffsetMode, OffsetDelay, OffsetNcoFreq: setting = 1'b1;
      default: setting = set_decoded;
    endcase
  end

  always_comb begin
    bad_value = 1'b0;
    if (offset == OffsetDelay) begin
      bad_value = regs.wdata[RoDelayWidth-1:0] < RoDelayWidth'(MinRoDelay);
    end else if (set_decoded && set_word == SetShift) begin
      bad_value = regs.wdata[InShiftWidth-1:0] > InShiftWidth'(MaxInShift);
    end else if (set_decoded && set_word == SetCharge) begin
      bad_value = regs.wdata[FilterWidth-1:0] > FilterWidth'(MaxFilter);
    end
  end

  // MODE is also locked from the arbitration of an RDO on to its start, so
  // that the RDO never meets host-update mode it was not rejected for.
  assign locked     = busy || (committed && offset == OffsetMode);
  assign refused    = decoded && regs.write && setting && (locked || bad_value);
  assign write_ok   = decoded && regs.write && !refused;
  assign mode_write = write_ok && (offset == OffsetMode);
  assign cmd_write  = write_ok && (offset == OffsetCmd);
  assign freq_write = write_ok && (offset == OffsetNcoFreq);

  // ===========================================================================
  // Input settings
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      charge_mode <= 1'b0;
      update_mode <= 1'b0;
      ro_delay    <= RoDelayWidth'(MinRoDelay);
    end else begin
      if (mode_write) begin
        charge_mode <= regs.wdata[ModeChargeBit];
        update_mode <= regs.wdata[ModeUpdateBit];
      end
      if (write_ok && offset == OffsetDelay) begin
        ro_delay <= regs.wdata[RoDelayWidth-1:0];
      end
    end
  end

  assign update_next = mode_write ? regs.wdata[ModeUpdateBit] : update_mode;

  // The NCO runs four cycles ahead of the samples and needs these multiples
  // of the step, so they are formed once at the write.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nco_step    <= '0;
      nco_step_x6 <= '0;
      nco_step_x7 <= '0;
    end else if (freq_write) begin
      nco_step    <= regs.wdata;
      nco_step_x6 <= (regs.wdata << 2) + (regs.wdata << 1);
      nco_step_x7 <= (regs.wdata << 3) - regs.wdata;
    end
  end

  // ===========================================================================
  // Discrimination sets
  // ===========================================================================

  for (genvar s = 0; s < NumDiscSets; s++) begin : g_set
    logic set_write;

    assign set_write = write_ok && set_decoded && (set_index == DiscSetWidth'(s));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sets[s].cosine      <= RotationReset[CoefWidth-1:0];
        sets[s].sine        <= RotationReset[RotationSineLsb+:CoefWidth];
        sets[s].threshold   <= '0;
        sets[s].in_shift    <= '0;
        sets[s].out_shift   <= '0;
        sets[s].weight_base <= '0;
        sets[s].filter      <= '0;
        sets[s].polarity    <= 1'b0;
        sets[s].dwell       <= '0;
      end else if (set_write) begin
        case (set_word)
          SetRotation: begin
            sets[s].cosine <= regs.wdata[CoefWidth-1:0];
            sets[s].sine   <= regs.wdata[RotationSineLsb+:CoefWidth];
          end
          SetThreshold: sets[s].threshold <= regs.wdata;
          SetShift: begin
            sets[s].in_shift  <= regs.wdata[InShiftWidth-1:0];
            sets[s].out_shift <= regs.wdata[ShiftOutLsb+:OutShiftWidth];
          end
          SetWeight: sets[s].weight_base <= regs.wdata[WeightAddrWidth-1:0];
          SetCharge: begin
            sets[s].filter   <= regs.wdata[FilterWidth-1:0];
            sets[s].polarity <= regs.wdata[ChargePolarityBit];
            sets[s].dwell    <= regs.wdata[ChargeDwellLsb+:DwellWidth];
          end
          default: ;
        endcase
      end
    end
  end

  // ===========================================================================
  // Readout reset
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      readout_reset <= 1'b0;
    end else begin
      readout_reset <= cmd_write && regs.wdata[CmdResetBit];
    end
  end

  // ===========================================================================
  // Read data and response
  // ===========================================================================

  always_comb begin
    disc_set_t set;
    set = sets[set_index];
    set_value = '0;
    case (set_word)
      SetRotation: begin
        set_value[CoefWidth-1:0]              = set.cosine;
        set_value[RotationSineLsb+:CoefWidth] = set.sine;
      end
      SetThreshold: set_value = set.threshold;
      SetShift: begin
        set_value[InShiftWidth-1:0]           = set.in_shift;
        set_value[ShiftOutLsb+:OutShiftWidth] = set.out_shift;
      end
      SetWeight:    set_value[WeightAddrWidth-1:0] = set.weight_base;
      SetCharge: begin
        set_value[FilterWidth-1:0]            = set.filter;
        set_value[ChargePolarityBit]          = set.polarity;
        set_value[ChargeDwellLsb+:DwellWidth] = set.dwell;
      end
      default:      set_value = '0;
    endcase
  end

  always_comb begin
    read_value = '0;
    case (offset)
      OffsetMode: begin
        read_value[ModeChargeBit] = charge_mode;
        read_value[ModeUpdateBit] = update_mode;
      end
      OffsetDelay: read_value[RoDelayWidth-1:0] = ro_delay;
      OffsetNcoFreq: read_value = nco_step;
      OffsetStatus: begin
        read_value[StatusBusyBit]   = busy;
        read_value[StatusUpdateBit] = update_mode;
        read_value[StatusResetBit]  = in_reset;
      end
      default: read_value = set_decoded ? set_value : '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.ack        <= 1'b0;
      regs.error      <= 1'b0;
      regs.error_code <= ERR_NONE;
      regs.rdata      <= '0;
    end else begin
      regs.ack <= decoded;
      regs.error <= refused;
      regs.error_code <= !refused ? ERR_NONE : locked ? ERR_REG_LOCKED : ERR_REG_VALUE;
      regs.rdata <= (decoded && !regs.write) ? read_value : '0;
    end
  end

endmodule
