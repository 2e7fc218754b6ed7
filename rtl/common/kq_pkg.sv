// =============================================================================
// kq_pkg.sv : shared widths, encodings, constants and types
// =============================================================================

package kq_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int NumChannels = 8;
  localparam int NumFrames = 4;
  localparam int NumInputs = 2;
  localparam int NumTriggers = 4;
  localparam int NumResultBits = 32;
  localparam int NumDiscSets = 4;
  localparam int NumCorrelators = 8;

  localparam int Lanes = 4;
  localparam int AdcLanes = 2;
  localparam int SampleWidth = 16;
  localparam int TimeWidth = 48;
  localparam int PhaseWidth = 32;
  localparam int FreqWidth = 28;
  localparam int AmpWidth = 16;
  localparam int EnvSampleWidth = 16;
  localparam int EnvScaleWidth = 17;
  localparam int SincosWidth = 18;
  localparam int SkewWidth = 8;
  localparam int SlewWidth = 16;
  localparam int TimeoutWidth = 32;
  localparam int WaitWidth = 44;
  localparam int PulseDurWidth = 16;
  localparam int WindowWidth = 32;
  localparam int DurationWidth = 44;

  localparam int ChannelIdWidth = $clog2(NumChannels);
  localparam int FrameIdWidth = $clog2(NumFrames);
  localparam int ResultBitWidth = $clog2(NumResultBits);
  localparam int TriggerIdWidth = $clog2(NumTriggers);
  localparam int DiscSetWidth = $clog2(NumDiscSets);
  localparam int TagWidth = 4;
  localparam int SumWidth = 48;

  // ===========================================================================
  // Memories
  // ===========================================================================

  localparam int InstrWidth = 64;
  localparam int ProgDepth = 1024;
  localparam int ProgAddrWidth = $clog2(ProgDepth);
  localparam int LineWidth = 256;
  localparam int InstrPerLine = LineWidth / InstrWidth;
  localparam int ProgLines = ProgDepth / InstrPerLine;
  localparam int ProgLineAddrWidth = $clog2(ProgLines);

  localparam int EnvDepth = 16384;
  localparam int EnvAddrWidth = $clog2(EnvDepth);
  localparam int EnvPerLine = LineWidth / EnvSampleWidth;
  localparam int EnvLines = EnvDepth / EnvPerLine;
  localparam int EnvLineAddrWidth = $clog2(EnvLines);
  localparam int EnvMacros = 4;
  localparam int EnvMacroDepth = EnvLines / EnvMacros;
  localparam int EnvWindow = Lanes + 1;
  localparam int EnvIdWidth = 6;
  localparam int NumEnvIds = 1 << EnvIdWidth;
  localparam int EnvLenWidth = EnvAddrWidth + 1;
  localparam int StretchWidth = 5;
  localparam int MaxStretch = 16;
  localparam int EnvFracWidth = 16;

  localparam int WeightDepth = 4096;
  localparam int WeightAddrWidth = $clog2(WeightDepth);

  // host memory bus, line granular
  localparam int MemLineAddrWidth = 11;
  localparam int MemRspLatency = 2;
  localparam int EnvRdLatency = 2;

  // ===========================================================================
  // Timing constants, in clock cycles
  // ===========================================================================

  localparam int LOut = 19;
  localparam int LResult = 10;
  localparam int LDeliver = 2;
  localparam int LAnn = 3;
  localparam int LStart = 15;
  localparam int LSync = 5;
  localparam int LBar = 7;
  localparam int LSwap = 9;
  localparam int LReg = 3;
  localparam int LReset = 2;
  localparam int LDrain = 84;
  localparam int MinRoDelay = 4;

  // chip link, section 12 of the specification
  localparam int LLinkTx = 5;
  localparam int LLinkFwd = 12;
  localparam int LLinkEcho = 10;
  localparam int LLinkCheck = 8;
  localparam int LLinkDeliver = 12;
  localparam int LLinkLoad = 10;
  localparam int LLinkValid = 2;
  localparam int LLinkPush = 2;
  localparam int LLinkEdge = 2;
  localparam int LLinkStop = 3;
  localparam int LLinkBreak = 3;
  localparam int LLinkMin = 16;

  // ===========================================================================
  // Instruction encoding
  // ===========================================================================

  typedef enum logic [3:0] {
    OP_ILLEGAL = 4'h0,
    OP_STA     = 4'h1,
    OP_STF     = 4'h2,
    OP_STP     = 4'h3,
    OP_STAP    = 4'h4,
    OP_RDO     = 4'h5,
    OP_WAIT    = 4'h6,
    OP_SYNC    = 4'h7,
    OP_BAR     = 4'h8,
    OP_END     = 4'h9
  } opcode_e;

  typedef enum logic [1:0] {
    COND_ALWAYS   = 2'd0,
    COND_IF_SET   = 2'd1,
    COND_IF_CLEAR = 2'd2,
    COND_ILLEGAL  = 2'd3
  } cond_mode_e;

  // common header
  localparam int OpcodeMsb = 63;
  localparam int OpcodeLsb = 60;
  localparam int SilentBit = 59;
  localparam int FrameMsb = 58;
  localparam int FrameLsb = 57;
  localparam int CondModeMsb = 56;
  localparam int CondModeLsb = 55;
  localparam int CondBitMsb = 54;
  localparam int CondBitLsb = 50;
  localparam int EnvIdMsb = 49;
  localparam int EnvIdLsb = 44;
  localparam int DurMsb = 43;
  localparam int DurLsb = 28;

  // pulse payloads
  localparam int AmpMsb = 15;
  localparam int AmpLsb = 0;
  localparam int FreqMsb = 27;
  localparam int FreqLsb = 0;
  localparam int StpModeBit = 16;
  localparam int StpPhaseMsb = 15;
  localparam int StpPhaseLsb = 0;
  localparam int StapAmpMsb = 27;
  localparam int StapAmpLsb = 14;
  localparam int StapPhaseMsb = 13;
  localparam int StapPhaseLsb = 0;

  // RDO
  localparam int RdoBitMsb = 54;
  localparam int RdoBitLsb = 50;
  localparam int RdoInputBit = 43;
  localparam int RdoDiscMsb = 42;
  localparam int RdoDiscLsb = 41;
  localparam int RdoResvMsb = 40;
  localparam int RdoResvLsb = 32;
  localparam int RdoWindowMsb = 31;
  localparam int RdoWindowLsb = 0;

  // WAIT, SYNC, BAR
  localparam int WaitMsb = 43;
  localparam int WaitLsb = 0;
  localparam int SyncTrigMsb = 33;
  localparam int SyncTrigLsb = 32;
  localparam int BarMaskMsb = 39;
  localparam int BarMaskLsb = 32;
  localparam int TimeoutMsb = 31;
  localparam int TimeoutLsb = 0;

  // ===========================================================================
  // Error and halt codes
  // ===========================================================================

  typedef enum logic [7:0] {
    ERR_NONE               = 8'h00,
    ERR_ILLEGAL_OPCODE     = 8'h01,
    ERR_ILLEGAL_FIELD      = 8'h02,
    ERR_ZERO_DURATION      = 8'h03,
    ERR_ENV_RANGE          = 8'h04,
    ERR_SHORT_END          = 8'h05,
    ERR_FETCH_PAST_END     = 8'h06,
    ERR_QUEUE_UNDERRUN     = 8'h07,
    ERR_SYNC_TIMEOUT       = 8'h08,
    ERR_BAR_TIMEOUT        = 8'h09,
    ERR_BAR_MEMBER_HALTED  = 8'h0a,
    ERR_SYNC_BROKEN        = 8'h0b,
    ERR_COND_LATE          = 8'h10,
    ERR_COND_INVALID       = 8'h11,
    ERR_STALE_RESULT       = 8'h12,
    ERR_RDO_BUSY           = 8'h13,
    ERR_RDO_COLLISION      = 8'h14,
    ERR_RDO_UPDATE_MODE    = 8'h15,
    ERR_RO_CLEAR_IN_WINDOW = 8'h16,
    ERR_RDO_CUT            = 8'h17,
    ERR_TRIGGER_GLITCH     = 8'h18,
    ERR_START_TIME         = 8'h20,
    ERR_START_BUSY         = 8'h21,
    ERR_START_RO_CLEAR     = 8'h22,
    ERR_START_ALIGN        = 8'h23,
    ERR_REG_LOCKED         = 8'h28,
    ERR_REG_VALUE          = 8'h29,
    ERR_MEM_LOCKED         = 8'h2a,
    ERR_MEM_BURST          = 8'h2b,
    ERR_SOFT_RESET         = 8'h2c,
    ERR_CAPTURE_OVERFLOW   = 8'h30,
    ERR_CAPTURE_WRITE      = 8'h31,
    ERR_LINK_CRC           = 8'h38,
    ERR_LINK_FRAME         = 8'h39,
    ERR_LINK_ECHO          = 8'h3a,
    ERR_LINK_RX_LOST       = 8'h3b,
    ERR_LINK_BEACON        = 8'h3c,
    ERR_LINK_TIMEOUT       = 8'h3d,
    ERR_LINK_RTT           = 8'h3e,
    ERR_LINK_LATE          = 8'h3f,
    ERR_LINK_UNLOCKED      = 8'h40,
    ERR_LINK_EVENT_FULL    = 8'h41,
    ERR_LINK_TX_FULL       = 8'h42,
    ERR_LINK_GAP           = 8'h43,
    ERR_LINK_STOP          = 8'h44
  } err_code_e;

  typedef enum logic [4:0] {
    SRC_CH0      = 5'd0,
    SRC_CH1      = 5'd1,
    SRC_CH2      = 5'd2,
    SRC_CH3      = 5'd3,
    SRC_CH4      = 5'd4,
    SRC_CH5      = 5'd5,
    SRC_CH6      = 5'd6,
    SRC_CH7      = 5'd7,
    SRC_TIMEBASE = 5'd8,
    SRC_TRIGGER  = 5'd9,
    SRC_HOST_REG = 5'd10,
    SRC_HOST_MEM = 5'd11,
    SRC_RO0      = 5'd12,
    SRC_RO1      = 5'd13,
    SRC_MEAS     = 5'd14,
    SRC_CAPTURE  = 5'd15,
    SRC_LINK     = 5'd16
  } err_source_e;

  localparam int NumErrSources = 17;
  localparam int ErrDetailWidth = 16;

  // ===========================================================================
  // Channel state
  // ===========================================================================

  typedef enum logic [2:0] {
    CH_IDLE     = 3'd0,
    CH_PRIMED   = 3'd1,
    CH_RUNNING  = 3'd2,
    CH_DRAINING = 3'd3,
    CH_DONE     = 3'd4,
    CH_HALTED   = 3'd5,
    CH_STOPPED  = 3'd6
  } ch_state_e;

  // ===========================================================================
  // Host buses
  // ===========================================================================

  localparam int RegAddrWidth = 16;
  localparam int RegDataWidth = 32;
  localparam int AxiIdWidth = 4;
  localparam int MemDataWidth = 64;
  localparam int MemAddrWidth = 20;
  localparam int CapAddrWidth = 40;
  localparam int CapDataWidth = 128;

  // ===========================================================================
  // Register map (byte addresses on the AXI4-Lite port)
  // ===========================================================================

  // Every constant of this section and of the memory map has a define in the
  // software header, and the header check compares them one by one. A field
  // is given by its Lsb and Width.

  // block bases
  localparam logic [15:0] RegGlobalBase = 16'h0000;
  localparam logic [15:0] RegTimebaseBase = 16'h0100;
  localparam logic [15:0] RegTriggerBase = 16'h0200;
  localparam logic [15:0] RegErrlogBase = 16'h0300;
  localparam logic [15:0] RegEnvBase = 16'h0400;
  localparam logic [15:0] RegLinkBase = 16'h0500;
  localparam logic [15:0] RegChannelBase = 16'h1000;
  localparam logic [15:0] RegChannelSpan = 16'h0100;
  localparam logic [15:0] RegReadoutBase = 16'h2000;
  localparam logic [15:0] RegRoSpan = 16'h0100;
  localparam logic [15:0] RegMeasBase = 16'h3000;
  localparam logic [15:0] RegStatsBase = 16'h3100;
  localparam logic [15:0] RegCaptureBase = 16'h4000;
  localparam int RegWordStride = 4;

  // global block
  localparam logic [7:0] RegId = 8'h00;
  localparam logic [7:0] RegVersion = 8'h04;
  localparam logic [7:0] RegScratch = 8'h08;
  localparam logic [31:0] BlockId = 32'h4b51_4355;
  localparam logic [31:0] BlockVersion = 32'h0001_0000;

  // time base and start block
  localparam logic [7:0] RegTimeLo = 8'h00;
  localparam logic [7:0] RegTimeHi = 8'h04;
  localparam logic [7:0] RegStartTimeLo = 8'h08;
  localparam logic [7:0] RegStartTimeHi = 8'h0c;
  localparam logic [7:0] RegStartCmd = 8'h10;
  localparam logic [7:0] RegChanSummary = 8'h18;

  localparam int TimeHiBitsLsb = 0;
  localparam int TimeHiBitsWidth = TimeWidth - RegDataWidth;

  // START command fields
  localparam int StartChanMaskLsb = 0;
  localparam int StartAbsoluteBit = 8;
  localparam int StartClearBit = 9;
  localparam int StartRoClearLsb = 12;

  // SUMMARY, one bit per channel
  localparam int SummaryBusyLsb = 0;
  localparam int SummaryBusyWidth = NumChannels;
  localparam int SummaryHaltedLsb = 8;
  localparam int SummaryHaltedWidth = NumChannels;
  localparam int SummaryDoneLsb = 16;
  localparam int SummaryDoneWidth = NumChannels;
  localparam int SummaryStoppedLsb = 24;
  localparam int SummaryStoppedWidth = NumChannels;

  // trigger block, one word per trigger
  localparam logic [7:0] RegTrigWidth = 8'h00;
  localparam logic [7:0] RegTrigGlitch = 8'h10;
  localparam logic [7:0] RegTrigLevel = 8'h20;
  localparam logic [7:0] RegTrigSource = 8'h24;
  localparam logic [7:0] RegTrigBroken = 8'h28;

  localparam int TrigWidthReset = 1;
  localparam int TrigWidthWLsb = 0;
  localparam int TrigWidthWWidth = 8;
  localparam int TrigLevelLinesLsb = 0;
  localparam int TrigLevelLinesWidth = NumTriggers;
  localparam int TrigSourceLinkLsb = 0;
  localparam int TrigSourceLinkWidth = NumTriggers;
  localparam int TrigBrokenLinesLsb = 0;
  localparam int TrigBrokenLinesWidth = NumTriggers;

  // error log block
  localparam logic [7:0] RegLogStatus = 8'h00;
  localparam logic [7:0] RegLogTimeLo = 8'h04;
  localparam logic [7:0] RegLogTimeHi = 8'h08;
  localparam logic [7:0] RegLogInfo = 8'h0c;
  localparam logic [7:0] RegLogDrops = 8'h10;
  localparam logic [7:0] RegLogSticky = 8'h14;
  localparam logic [7:0] RegIrqStatus = 8'h18;
  localparam logic [7:0] RegIrqEnable = 8'h1c;

  localparam int LogRecordDepth = 16;
  localparam int LogStatusCountLsb = 0;
  localparam int LogStatusCountWidth = 5;
  localparam int LogTimeHiBitsLsb = 0;
  localparam int LogTimeHiBitsWidth = TimeWidth - RegDataWidth;
  localparam int LogStickyFlagsLsb = 0;
  localparam int LogStickyFlagsWidth = NumErrSources;
  localparam int LogInfoDetailLsb = 0;
  localparam int LogInfoDetailWidth = ErrDetailWidth;
  localparam int LogInfoCodeLsb = 16;
  localparam int LogInfoCodeWidth = 8;
  localparam int LogInfoSourceLsb = 24;
  localparam int LogInfoSourceWidth = 5;
  localparam int LogInfoValidLsb = 31;
  localparam int LogInfoValidWidth = 1;
  localparam int LogDetailBitLsb = 0;
  localparam int LogDetailBitWidth = ResultBitWidth;
  localparam int LogDetailAddrLsb = ResultBitWidth;
  localparam int LogDetailAddrWidth = ProgAddrWidth;
  localparam int LogMemAddrLsb = MemAddrWidth - ErrDetailWidth;
  localparam int LogMemAddrWidth = ErrDetailWidth;

  // interrupt causes
  localparam int IrqLogLsb = 0;
  localparam int IrqLogWidth = 1;
  localparam int IrqHaltedLsb = 1;
  localparam int IrqHaltedWidth = 1;
  localparam int IrqDoneLsb = 2;
  localparam int IrqDoneWidth = 1;
  localparam int IrqCapThresholdLsb = 3;
  localparam int IrqCapThresholdWidth = 1;
  localparam int IrqCapOverflowLsb = 4;
  localparam int IrqCapOverflowWidth = 1;
  localparam int IrqCapErrorLsb = 5;
  localparam int IrqCapErrorWidth = 1;

  // link block
  localparam logic [7:0] RegLinkCtrl = 8'h00;
  localparam logic [7:0] RegLinkCmd = 8'h04;
  localparam logic [7:0] RegLinkTrigger = 8'h08;
  localparam logic [7:0] RegLinkStatus = 8'h0c;
  localparam logic [7:0] RegLinkDelay = 8'h10;
  localparam logic [7:0] RegLinkRxLatency = 8'h14;
  localparam logic [7:0] RegLinkTrim = 8'h18;
  localparam logic [7:0] RegLinkTrigLatency = 8'h1c;
  localparam logic [7:0] RegLinkBeaconInterval = 8'h20;
  localparam logic [7:0] RegLinkBeaconTimeout = 8'h24;
  localparam logic [7:0] RegLinkEchoInterval = 8'h28;
  localparam logic [7:0] RegLinkEchoCount = 8'h2c;
  localparam logic [7:0] RegLinkCrcErrors = 8'h30;
  localparam logic [7:0] RegLinkDrops = 8'h34;

  localparam int LinkTrigLatencyReset = 256;
  localparam int LinkBeaconIntervalReset = 0;
  localparam int LinkBeaconTimeoutReset = 4096;
  localparam int LinkEchoIntervalReset = 1024;
  localparam int LinkEchoCountReset = 4;
  localparam int LinkIntervalMin = 256;

  localparam int LinkCtrlFollowerLsb = 0;
  localparam int LinkCtrlFollowerWidth = 1;
  localparam int LinkCtrlStopLsb = 1;
  localparam int LinkCtrlStopWidth = 1;
  localparam int LinkCmdRestartLsb = 0;
  localparam int LinkCmdRestartWidth = 1;
  localparam int LinkTriggerLinesLsb = 0;
  localparam int LinkTriggerLinesWidth = NumTriggers;
  localparam int LinkStatusStateLsb = 0;
  localparam int LinkStatusStateWidth = 2;
  localparam int LinkStatusOddLsb = 2;
  localparam int LinkStatusOddWidth = 1;
  localparam int LinkStatusUpValidLsb = 3;
  localparam int LinkStatusUpValidWidth = 1;
  localparam int LinkStatusDownValidLsb = 4;
  localparam int LinkStatusDownValidWidth = 1;
  localparam int LinkStatusEventsLsb = 8;
  localparam int LinkStatusEventsWidth = 3;
  localparam int LinkStatusSeqLsb = 16;
  localparam int LinkStatusSeqWidth = 8;
  localparam int LinkDelayValueLsb = 0;
  localparam int LinkDelayValueWidth = 16;
  localparam int LinkDelayRttLsb = 16;
  localparam int LinkDelayRttWidth = 16;
  localparam int LinkRxLatencyUpLsb = 0;
  localparam int LinkRxLatencyUpWidth = 8;
  localparam int LinkRxLatencyDownLsb = 8;
  localparam int LinkRxLatencyDownWidth = 8;
  localparam int LinkTrimValueLsb = 0;
  localparam int LinkTrimValueWidth = 8;
  localparam int LinkTrigLatencyValueLsb = 0;
  localparam int LinkTrigLatencyValueWidth = 16;
  localparam int LinkIntervalValueLsb = 0;
  localparam int LinkIntervalValueWidth = 16;
  localparam int LinkEchoCountValueLsb = 0;
  localparam int LinkEchoCountValueWidth = 4;
  localparam int LinkCrcErrorsUpLsb = 0;
  localparam int LinkCrcErrorsUpWidth = 16;
  localparam int LinkCrcErrorsDownLsb = 16;
  localparam int LinkCrcErrorsDownWidth = 16;

  // envelope block
  localparam logic [7:0] RegEnvCount = 8'h00;

  localparam int EnvCountIdLsb = 0;
  localparam int EnvCountIdWidth = EnvIdWidth;

  // channel block
  localparam logic [7:0] RegChCtrl = 8'h00;
  localparam logic [7:0] RegChCmd = 8'h04;
  localparam logic [7:0] RegChStatus = 8'h08;
  localparam logic [7:0] RegChSkew = 8'h0c;
  localparam logic [7:0] RegChSlew = 8'h10;
  localparam logic [7:0] RegChTimeout = 8'h14;
  localparam logic [7:0] RegChViolation = 8'h18;
  localparam logic [7:0] RegChClipI = 8'h1c;
  localparam logic [7:0] RegChClipQ = 8'h20;
  localparam logic [7:0] RegChPc = 8'h24;

  // One rule word per frame. The IIR words run A_1, B_1, A_2, B_2, and each
  // FIR word holds two taps.
  localparam logic [7:0] RegChRule = 8'h40;
  localparam logic [7:0] RegChIirD1 = 8'h50;
  localparam logic [7:0] RegChIirB1 = 8'h60;
  localparam logic [7:0] RegChIirD2 = 8'h70;
  localparam logic [7:0] RegChIirB2 = 8'h80;
  localparam logic [7:0] RegChQmcI = 8'h90;
  localparam logic [7:0] RegChQmcQ = 8'h94;
  localparam logic [7:0] RegChOffset = 8'h98;
  localparam logic [7:0] RegChFirI = 8'ha0;
  localparam logic [7:0] RegChFirQ = 8'hc0;

  localparam int NumIirCoefs = Lanes;
  localparam int NumFirTaps = 16;

  localparam logic [31:0] DefaultTimeout = 32'h0100_0000;
  localparam logic [31:0] ChQmcIReset = 32'h0000_4000;
  localparam logic [31:0] ChQmcQReset = 32'h4000_0000;
  localparam logic [31:0] ChFir0Reset = 32'h0000_4000;
  localparam logic [15:0] Q214One = 16'h4000;

  localparam int ChCtrlModeLsb = 0;
  localparam int ChCtrlModeWidth = 1;
  localparam int ChCtrlBankLsb = 1;
  localparam int ChCtrlBankWidth = 1;
  localparam int ChModeRf = 0;
  localparam int ChModeDc = 1;
  localparam int ChCmdStopLsb = 0;
  localparam int ChCmdStopWidth = 1;
  localparam int ChCmdArmLsb = 1;
  localparam int ChCmdArmWidth = 1;
  localparam int ChCmdDisarmLsb = 2;
  localparam int ChCmdDisarmWidth = 1;
  localparam int ChStatusStateLsb = 0;
  localparam int ChStatusStateWidth = 3;
  localparam int ChStatusBankLsb = 3;
  localparam int ChStatusBankWidth = 1;
  localparam int ChStatusArmedLsb = 4;
  localparam int ChStatusArmedWidth = 1;
  localparam int ChStatusReadyLsb = 5;
  localparam int ChStatusReadyWidth = 1;
  localparam int ChStatusHaltCodeLsb = 8;
  localparam int ChStatusHaltCodeWidth = 8;
  localparam int ChStatusHaltAddrLsb = 16;
  localparam int ChStatusHaltAddrWidth = ProgAddrWidth;
  localparam int ChSkewSamplesLsb = 0;
  localparam int ChSkewSamplesWidth = SkewWidth;
  localparam int ChSlewRateLsb = 0;
  localparam int ChSlewRateWidth = SlewWidth;
  localparam int ChPcAddrLsb = 0;
  localparam int ChPcAddrWidth = ProgAddrWidth;
  localparam int ChViolationLateLsb = 0;
  localparam int ChViolationLateWidth = 1;
  localparam int ChViolationInvalidLsb = 1;
  localparam int ChViolationInvalidWidth = 1;
  localparam int ChRuleEnableLsb = 0;
  localparam int ChRuleEnableWidth = 1;
  localparam int ChRulePolarityLsb = 1;
  localparam int ChRulePolarityWidth = 1;
  localparam int ChRuleBitLsb = 2;
  localparam int ChRuleBitWidth = ResultBitWidth;
  localparam int ChRuleStepLsb = 16;
  localparam int ChRuleStepWidth = 16;
  localparam int ChIirDecayLsb = 0;
  localparam int ChIirDecayWidth = 22;
  localparam int ChIirDecayFracBits = 26;
  localparam int ChIirGainLsb = 0;
  localparam int ChIirGainWidth = 30;
  localparam int ChIirGainFracBits = 32;
  localparam int ChCoefFirstLsb = 0;
  localparam int ChCoefFirstWidth = 16;
  localparam int ChCoefSecondLsb = 16;
  localparam int ChCoefSecondWidth = 16;

  // readout block, one per input
  localparam logic [7:0] RegRoMode = 8'h00;
  localparam logic [7:0] RegRoDelay = 8'h04;
  localparam logic [7:0] RegRoNcoFreq = 8'h08;
  localparam logic [7:0] RegRoStatus = 8'h0c;
  localparam logic [7:0] RegRoCmd = 8'h10;
  localparam logic [7:0] RegRoSetBase = 8'h40;
  localparam logic [7:0] RegRoSetSpan = 8'h20;

  // words of one discrimination set, from the set base
  localparam logic [7:0] RegRoRotation = 8'h00;
  localparam logic [7:0] RegRoThreshold = 8'h04;
  localparam logic [7:0] RegRoShift = 8'h08;
  localparam logic [7:0] RegRoWeight = 8'h0c;
  localparam logic [7:0] RegRoCharge = 8'h10;

  localparam int RoDelayReset = MinRoDelay;
  localparam logic [31:0] RoRotationReset = 32'h0000_7fff;
  localparam int RoSenseReflect = 0;
  localparam int RoSenseCharge = 1;
  localparam int RoShiftInMax = 16;
  localparam int RoChargeLengthMax = 8;

  localparam int RoModeSenseLsb = 0;
  localparam int RoModeSenseWidth = 1;
  localparam int RoModeUpdateLsb = 1;
  localparam int RoModeUpdateWidth = 1;
  localparam int RoDelayCyclesLsb = 0;
  localparam int RoDelayCyclesWidth = 16;
  localparam int RoStatusBusyLsb = 0;
  localparam int RoStatusBusyWidth = 1;
  localparam int RoStatusUpdateLsb = 1;
  localparam int RoStatusUpdateWidth = 1;
  localparam int RoStatusResetLsb = 2;
  localparam int RoStatusResetWidth = 1;
  localparam int RoCmdResetLsb = 0;
  localparam int RoCmdResetWidth = 1;
  localparam int RoRotationCosLsb = 0;
  localparam int RoRotationCosWidth = 16;
  localparam int RoRotationSinLsb = 16;
  localparam int RoRotationSinWidth = 16;
  localparam int RoShiftInLsb = 0;
  localparam int RoShiftInWidth = 5;
  localparam int RoShiftOutLsb = 8;
  localparam int RoShiftOutWidth = 5;
  localparam int RoWeightBaseLsb = 0;
  localparam int RoWeightBaseWidth = WeightAddrWidth;
  localparam int RoChargeLengthLsb = 0;
  localparam int RoChargeLengthWidth = 4;
  localparam int RoChargePolarityLsb = 8;
  localparam int RoChargePolarityWidth = 1;
  localparam int RoChargeDwellLsb = 16;
  localparam int RoChargeDwellWidth = 16;

  // measurement block
  localparam logic [7:0] RegMeasDefault = 8'h00;
  localparam logic [7:0] RegMeasValid = 8'h04;
  localparam logic [7:0] RegMeasValue = 8'h08;
  localparam logic [7:0] RegMeasInvalid = 8'h0c;
  localparam logic [7:0] RegMeasPending = 8'h10;
  localparam logic [7:0] RegMeasStale = 8'h14;
  localparam logic [7:0] RegMeasRejected = 8'h18;

  // statistics block, JOINT words per correlator c, value a, value b
  localparam logic [7:0] RegStatsClear = 8'h00;
  localparam logic [7:0] RegStatsSelect = 8'h04;
  localparam logic [7:0] RegStatsShots = 8'h08;
  localparam logic [7:0] RegStatsOnes = 8'h0c;
  localparam logic [7:0] RegStatsInvalids = 8'h10;
  localparam logic [7:0] RegStatsSumILo = 8'h14;
  localparam logic [7:0] RegStatsSumIHi = 8'h18;
  localparam logic [7:0] RegStatsSumQLo = 8'h1c;
  localparam logic [7:0] RegStatsSumQHi = 8'h20;
  localparam logic [7:0] RegStatsPair = 8'h40;
  localparam logic [7:0] RegStatsJoint = 8'h80;
  localparam int RegStatsJointSpan = 16;

  localparam int StatsClearAllLsb = 0;
  localparam int StatsClearAllWidth = 1;
  localparam int StatsSelectBitLsb = 0;
  localparam int StatsSelectBitWidth = ResultBitWidth;
  localparam int StatsPairALsb = 0;
  localparam int StatsPairAWidth = ResultBitWidth;
  localparam int StatsPairBLsb = 8;
  localparam int StatsPairBWidth = ResultBitWidth;
  localparam int StatsPairEnableLsb = 16;
  localparam int StatsPairEnableWidth = 1;

  // capture block
  localparam logic [7:0] RegCapCtrl = 8'h00;
  localparam logic [7:0] RegCapCmd = 8'h04;
  localparam logic [7:0] RegCapStatus = 8'h08;
  localparam logic [7:0] RegCapBaseLo = 8'h0c;
  localparam logic [7:0] RegCapBaseHi = 8'h10;
  localparam logic [7:0] RegCapSize = 8'h14;
  localparam logic [7:0] RegCapWptr = 8'h18;
  localparam logic [7:0] RegCapRptr = 8'h1c;
  localparam logic [7:0] RegCapThreshold = 8'h20;
  localparam logic [7:0] RegCapDrops = 8'h24;

  localparam int CapStatusReset = 1;
  localparam int CapSizeReset = 12;
  localparam int CapSizeMin = 12;
  localparam int CapSizeMax = 32;

  localparam int CapCtrlRaw0Lsb = 0;
  localparam int CapCtrlRaw0Width = 1;
  localparam int CapCtrlRaw1Lsb = 1;
  localparam int CapCtrlRaw1Width = 1;
  localparam int CapCtrlResultsLsb = 2;
  localparam int CapCtrlResultsWidth = 1;
  localparam int CapCmdResetLsb = 0;
  localparam int CapCmdResetWidth = 1;
  localparam int CapCmdClearStopLsb = 1;
  localparam int CapCmdClearStopWidth = 1;
  localparam int CapStatusIdleLsb = 0;
  localparam int CapStatusIdleWidth = 1;
  localparam int CapStatusStoppedLsb = 1;
  localparam int CapStatusStoppedWidth = 1;
  localparam int CapStatusOverflowLsb = 2;
  localparam int CapStatusOverflowWidth = 1;
  localparam int CapBaseHiBitsLsb = 0;
  localparam int CapBaseHiBitsWidth = CapAddrWidth - RegDataWidth;
  localparam int CapSizeLog2Lsb = 0;
  localparam int CapSizeLog2Width = 6;

  // capture record, four 64-bit words
  localparam int CapRecordBytes = 2 * CapDataWidth / 8;
  localparam int CapRecStampWord = 0;
  localparam int CapRecIndexWord = 1;
  localparam int CapRecSumIWord = 2;
  localparam int CapRecSumQWord = 3;
  localparam int CapRecSampleByte = CapDataWidth / 8;
  localparam int CapRecMaxSamples = CapDataWidth / SampleWidth;
  localparam int CapKindRaw = 1;
  localparam int CapKindIntegrated = 2;

  localparam int CapRecStampLsb = 0;
  localparam int CapRecStampWidth = TimeWidth;
  localparam int CapRecKindLsb = 48;
  localparam int CapRecKindWidth = 2;
  localparam int CapRecInputLsb = 50;
  localparam int CapRecInputWidth = 1;
  localparam int CapRecBitLsb = 51;
  localparam int CapRecBitWidth = ResultBitWidth;
  localparam int CapRecTagLsb = 56;
  localparam int CapRecTagWidth = TagWidth;
  localparam int CapRecCountLsb = 60;
  localparam int CapRecCountWidth = 4;
  localparam int CapRecIndexLsb = 0;
  localparam int CapRecIndexWidth = WindowWidth + 1;
  localparam int CapRecValueLsb = 33;
  localparam int CapRecValueWidth = 1;
  localparam int CapRecInvalidLsb = 34;
  localparam int CapRecInvalidWidth = 1;

  // ===========================================================================
  // Memory map (byte addresses on the AXI4 slave port)
  // ===========================================================================

  localparam logic [19:0] MemProgBase = 20'h0_0000;
  localparam logic [19:0] MemProgChanSpan = 20'h0_4000;
  localparam logic [19:0] MemProgBankSpan = 20'h0_2000;
  localparam logic [19:0] MemEnvBase = 20'h2_0000;
  localparam logic [19:0] MemEnvSpan = 20'h0_8000;
  localparam logic [19:0] MemDescBase = 20'h2_8000;
  localparam logic [19:0] MemDescSpan = 20'h0_0200;
  localparam logic [19:0] MemWeightBase = 20'h3_0000;
  localparam logic [19:0] MemWeightSpan = 20'h0_2000;

  // descriptor entry, 64 bits
  localparam int DescStartLsb = 0;
  localparam int DescStartWidth = EnvAddrWidth;
  localparam int DescLengthLsb = 16;
  localparam int DescLengthWidth = EnvLenWidth;
  localparam int DescStretchLsb = 32;
  localparam int DescStretchWidth = StretchWidth - 1;

  // ===========================================================================
  // Chip link frames
  // ===========================================================================

  localparam int LinkWordWidth = 16;
  localparam int LinkFrameWords = 6;
  localparam int LinkRxLatencyWidth = 8;
  localparam int LinkSeqWidth = 8;
  localparam int LinkHoldWidth = 16;
  localparam int LinkDelayWidth = 16;
  localparam int LinkTrimWidth = 8;
  localparam int LinkEventDepth = 4;
  localparam int LinkTrigQueueDepth = 2;
  localparam int LLinkWait = 4 * LinkFrameWords - 1;

  // error lanes of the link, in log lane order
  localparam int NumLinkLanes = 7;
  localparam int LinkLaneUpRx = 0;
  localparam int LinkLaneDownRx = 1;
  localparam int LinkLaneLock = 2;
  localparam int LinkLaneDrop = 3;
  localparam int LinkLaneTx = 4;
  localparam int LinkLaneGap = 5;
  localparam int LinkLaneStop = 6;

  // transmit pipeline of a link port, push to ready cycle
  localparam int LLinkPortTx = 2;

  localparam logic [LinkWordWidth-1:0] LinkIdleWord = 16'h0000;
  localparam logic [11:0] LinkStartMark = 12'hd5c;
  localparam logic [LinkWordWidth-1:0] LinkCrcPoly = 16'h1021;
  localparam logic [LinkWordWidth-1:0] LinkCrcInit = 16'hffff;

  typedef enum logic [3:0] {
    FRAME_BEACON   = 4'h1,
    FRAME_ECHO_REQ = 4'h2,
    FRAME_ECHO_RSP = 4'h3,
    FRAME_TRIGGER  = 4'h4
  } frame_type_e;

  typedef enum logic [1:0] {
    LINK_DOWN      = 2'd0,
    LINK_MEASURING = 2'd1,
    LINK_ALIGNING  = 2'd2,
    LINK_LOCKED    = 2'd3
  } link_state_e;

  // field and payload positions
  localparam int FrameEchoSeqLsb = 0;
  localparam int FrameEchoLatencyLsb = 8;
  localparam int FrameBeaconSeqLsb = 8;
  localparam int FrameTrigLinesLsb = 0;
  localparam int FrameTrigSeqLsb = 8;

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef logic [TimeWidth-1:0] time_t;
  typedef logic [PhaseWidth-1:0] phase_t;
  typedef logic signed [SampleWidth-1:0] sample_t;

  typedef struct packed {
    logic                    flat;
    logic [EnvAddrWidth-1:0] start;
    logic [EnvLenWidth-1:0]  length;
    logic [StretchWidth-1:0] stretch;
  } env_desc_t;

  typedef struct packed {
    logic [ProgAddrWidth-1:0]   pc;
    opcode_e                    op;
    logic                       halt;
    err_code_e                  halt_code;
    logic                       silent;
    logic [FrameIdWidth-1:0]    frame;
    cond_mode_e                 cond_mode;
    logic [ResultBitWidth-1:0]  cond_bit;
    logic [DurationWidth-1:0]   duration;
    logic                       amp_upd;
    logic signed [AmpWidth-1:0] amp;
    logic                       freq_upd;
    logic [FreqWidth-1:0]       freq;
    logic                       phase_upd;
    logic                       phase_add;
    phase_t                     phase;
    env_desc_t                  env;
    logic                       rdo_input;
    logic [ResultBitWidth-1:0]  rdo_bit;
    logic [DiscSetWidth-1:0]    rdo_disc;
    logic [TriggerIdWidth-1:0]  sync_trigger;
    logic [NumChannels-1:0]     bar_mask;
    logic [TimeoutWidth-1:0]    timeout;
  } instr_t;

  typedef struct packed {
    logic                       active;
    logic                       start;
    logic                       run_start;
    logic                       frames_clear;
    logic                       on;
    logic [FrameIdWidth-1:0]    frame;
    logic signed [AmpWidth-1:0] amp;
    logic                       freq_upd;
    logic [FreqWidth-1:0]       freq;
    logic                       phase_upd;
    logic                       phase_add;
    phase_t                     phase;
    logic                       env_restart;
    env_desc_t                  env;
  } ctrl_t;

endpackage
