// =============================================================================
// kq_isa.h : constants, encodings and instruction assembler
// =============================================================================

#pragma once

#include <cstdint>
#include <string>
#include <utility>
#include <vector>

namespace kq {

// =============================================================================
// Sizes and latencies
// =============================================================================

constexpr int NumChannels = 8;
constexpr int NumFrames = 4;
constexpr int NumTriggers = 4;
constexpr int NumInputs = 2;
constexpr int Lanes = 4;
constexpr int AdcLanes = 2;
constexpr int NumErrSources = 17;
constexpr int NumLogLanes = 35;
constexpr int LogDepth = 16;
constexpr int NumResultBits = 32;
constexpr int NumDiscSets = 4;

constexpr int ProgDepth = 1024;
constexpr int EnvDepth = 16384;
constexpr int NumEnvIds = 64;
constexpr int WeightDepth = 4096;

constexpr int LOut = 19;
constexpr int LResult = 10;
constexpr int LDeliver = 2;
constexpr int LAnn = 3;
constexpr int LStart = 15;
constexpr int LSync = 5;
constexpr int LBar = 7;
constexpr int LSwap = 9;
constexpr int LReg = 3;
constexpr int LDrain = 84;
constexpr int MinRoDelay = 4;
constexpr int BarHaltDelay = 3;

constexpr uint64_t TimeMask = (uint64_t{1} << 48) - 1;
constexpr uint32_t DefaultTimeout = 0x01000000;
constexpr int32_t FlatEnvelope = 32768;
constexpr int ReadoutResetCycles = 16;

// chip link
constexpr int LLinkTx = 5;
constexpr int LLinkFwd = 12;
constexpr int LLinkEcho = 10;
constexpr int LLinkCheck = 8;
constexpr int LLinkDeliver = 12;
constexpr int LLinkLoad = 10;
constexpr int LLinkValid = 2;
constexpr int LLinkPush = 2;
constexpr int LLinkEdge = 2;
constexpr int LLinkStop = 3;
constexpr int LLinkBreak = 3;
constexpr int LLinkMin = 16;
constexpr int LinkFrameWords = 6;
constexpr int LLinkWait = 4 * LinkFrameWords - 1;
constexpr int LinkEventDepth = 4;
constexpr int LinkTrigQueueDepth = 2;
constexpr int LinkIntervalMin = 256;
constexpr uint32_t LinkTrigLatencyReset = 256;
constexpr uint32_t LinkBeaconTimeoutReset = 4096;
constexpr uint32_t LinkEchoIntervalReset = 1024;
constexpr uint32_t LinkEchoCountReset = 4;
constexpr unsigned LinkStartMark = 0xd5c;
constexpr unsigned LinkCrcPoly = 0x1021;
constexpr unsigned LinkCrcInit = 0xffff;
constexpr unsigned LinkHoldMax = 0xffff;
constexpr int LinkPortUp = 0;
constexpr int LinkPortDown = 1;
constexpr int NumLinkPorts = 2;

// error lanes of the link, from the first link lane of the log
constexpr unsigned LinkLaneBase = 28;
constexpr unsigned LinkLaneUpRx = 0;
constexpr unsigned LinkLaneDownRx = 1;
constexpr unsigned LinkLaneLock = 2;
constexpr unsigned LinkLaneDrop = 3;
constexpr unsigned LinkLaneTx = 4;
constexpr unsigned LinkLaneGap = 5;
constexpr unsigned LinkLaneStop = 6;
constexpr unsigned CaptureLane = 27;

// =============================================================================
// Encodings
// =============================================================================

enum Opcode : unsigned {
  OpIllegal = 0x0,
  OpSta     = 0x1,
  OpStf     = 0x2,
  OpStp     = 0x3,
  OpStap    = 0x4,
  OpRdo     = 0x5,
  OpWait    = 0x6,
  OpSync    = 0x7,
  OpBar     = 0x8,
  OpEnd     = 0x9,
};

enum ErrCode : unsigned {
  ErrNone            = 0x00,
  ErrIllegalOpcode   = 0x01,
  ErrIllegalField    = 0x02,
  ErrZeroDuration    = 0x03,
  ErrEnvRange        = 0x04,
  ErrShortEnd        = 0x05,
  ErrFetchPastEnd    = 0x06,
  ErrQueueUnderrun   = 0x07,
  ErrSyncTimeout     = 0x08,
  ErrBarTimeout      = 0x09,
  ErrBarMemberHalted = 0x0a,
  ErrSyncBroken      = 0x0b,
  ErrCondLate        = 0x10,
  ErrCondInvalid     = 0x11,
  ErrStaleResult     = 0x12,
  ErrRdoBusy         = 0x13,
  ErrRdoCollision    = 0x14,
  ErrRdoUpdateMode   = 0x15,
  ErrRoClearInWindow = 0x16,
  ErrRdoCut          = 0x17,
  ErrTriggerGlitch   = 0x18,
  ErrStartTime       = 0x20,
  ErrStartBusy       = 0x21,
  ErrStartRoClear    = 0x22,
  ErrStartAlign      = 0x23,
  ErrRegLocked       = 0x28,
  ErrRegValue        = 0x29,
  ErrMemLocked       = 0x2a,
  ErrMemBurst        = 0x2b,
  ErrSoftReset       = 0x2c,
  ErrCaptureOverflow = 0x30,
  ErrCaptureWrite    = 0x31,
  ErrLinkCrc         = 0x38,
  ErrLinkFrame       = 0x39,
  ErrLinkEcho        = 0x3a,
  ErrLinkRxLost      = 0x3b,
  ErrLinkBeacon      = 0x3c,
  ErrLinkTimeout     = 0x3d,
  ErrLinkRtt         = 0x3e,
  ErrLinkLate        = 0x3f,
  ErrLinkUnlocked    = 0x40,
  ErrLinkEventFull   = 0x41,
  ErrLinkTxFull      = 0x42,
  ErrLinkGap         = 0x43,
  ErrLinkStop        = 0x44,
};

enum Source : unsigned {
  SrcTimebase = 8,
  SrcTrigger  = 9,
  SrcHostReg  = 10,
  SrcHostMem  = 11,
  SrcRo0      = 12,
  SrcRo1      = 13,
  SrcMeas     = 14,
  SrcCapture  = 15,
  SrcLink     = 16,
};

enum FrameType : unsigned {
  FrameBeacon  = 0x1,
  FrameEchoReq = 0x2,
  FrameEchoRsp = 0x3,
  FrameTrigger = 0x4,
};

enum LinkState : unsigned {
  LinkDown      = 0,
  LinkMeasuring = 1,
  LinkAligning  = 2,
  LinkLocked    = 3,
};

enum ChState : unsigned {
  ChIdle     = 0,
  ChPrimed   = 1,
  ChRunning  = 2,
  ChDraining = 3,
  ChDone     = 4,
  ChHalted   = 5,
  ChStopped  = 6,
};

enum Resp : unsigned {
  RespOkay   = 0,
  RespExokay = 1,
  RespSlverr = 2,
  RespDecerr = 3,
};

enum Burst : unsigned {
  BurstFixed = 0,
  BurstIncr  = 1,
  BurstWrap  = 2,
};

// =============================================================================
// Register map
// =============================================================================

constexpr uint32_t RegGlobalBase = 0x0000;
constexpr uint32_t RegTimebaseBase = 0x0100;
constexpr uint32_t RegTriggerBase = 0x0200;
constexpr uint32_t RegErrlogBase = 0x0300;
constexpr uint32_t RegEnvBase = 0x0400;
constexpr uint32_t RegChannelBase = 0x1000;
constexpr uint32_t RegChannelSpan = 0x0100;
constexpr uint32_t RegReadoutBase = 0x2000;
constexpr uint32_t RegReadoutSpan = 0x0100;
constexpr uint32_t RegMeasBase = 0x3000;
constexpr uint32_t RegLinkBase = 0x0500;

constexpr uint32_t RegId = 0x00;
constexpr uint32_t RegVersion = 0x04;
constexpr uint32_t RegScratch = 0x08;
constexpr uint32_t BlockId = 0x4b514355;
constexpr uint32_t BlockVersion = 0x00010000;

constexpr uint32_t RegTimeLo = 0x00;
constexpr uint32_t RegTimeHi = 0x04;
constexpr uint32_t RegStartTimeLo = 0x08;
constexpr uint32_t RegStartTimeHi = 0x0c;
constexpr uint32_t RegStartCmd = 0x10;
constexpr uint32_t RegChanSummary = 0x18;

constexpr uint32_t RegTrigWidth = 0x00;
constexpr uint32_t RegTrigGlitch = 0x10;
constexpr uint32_t RegTrigLevel = 0x20;
constexpr uint32_t RegTrigSource = 0x24;
constexpr uint32_t RegTrigBroken = 0x28;

constexpr uint32_t RegLogStatus = 0x00;
constexpr uint32_t RegLogTimeLo = 0x04;
constexpr uint32_t RegLogTimeHi = 0x08;
constexpr uint32_t RegLogInfo = 0x0c;
constexpr uint32_t RegLogDrops = 0x10;
constexpr uint32_t RegLogSticky = 0x14;
constexpr uint32_t RegIrqStatus = 0x18;
constexpr uint32_t RegIrqEnable = 0x1c;

constexpr uint32_t RegEnvCount = 0x00;

constexpr uint32_t RegChCtrl = 0x00;
constexpr uint32_t RegChCmd = 0x04;
constexpr uint32_t RegChStatus = 0x08;
constexpr uint32_t RegChSkew = 0x0c;
constexpr uint32_t RegChSlew = 0x10;
constexpr uint32_t RegChTimeout = 0x14;
constexpr uint32_t RegChViolation = 0x18;
constexpr uint32_t RegChClipI = 0x1c;
constexpr uint32_t RegChClipQ = 0x20;
constexpr uint32_t RegChPc = 0x24;
constexpr uint32_t RegChRule = 0x40;

// readout input block
constexpr uint32_t RegRoMode = 0x00;
constexpr uint32_t RegRoDelay = 0x04;
constexpr uint32_t RegRoNcoFreq = 0x08;
constexpr uint32_t RegRoStatus = 0x0c;
constexpr uint32_t RegRoCmd = 0x10;
constexpr uint32_t RegRoSetBase = 0x40;
constexpr uint32_t RegRoSetSpan = 0x20;
constexpr uint32_t RegRoRotation = 0x00;
constexpr uint32_t RegRoThreshold = 0x04;
constexpr uint32_t RegRoShift = 0x08;
constexpr uint32_t RegRoWeight = 0x0c;
constexpr uint32_t RegRoCharge = 0x10;

// link block
constexpr uint32_t RegLinkCtrl = 0x00;
constexpr uint32_t RegLinkCmd = 0x04;
constexpr uint32_t RegLinkTrigger = 0x08;
constexpr uint32_t RegLinkStatus = 0x0c;
constexpr uint32_t RegLinkDelay = 0x10;
constexpr uint32_t RegLinkRxLatency = 0x14;
constexpr uint32_t RegLinkTrim = 0x18;
constexpr uint32_t RegLinkTrigLatency = 0x1c;
constexpr uint32_t RegLinkBeaconInterval = 0x20;
constexpr uint32_t RegLinkBeaconTimeout = 0x24;
constexpr uint32_t RegLinkEchoInterval = 0x28;
constexpr uint32_t RegLinkEchoCount = 0x2c;
constexpr uint32_t RegLinkCrcErrors = 0x30;
constexpr uint32_t RegLinkDrops = 0x34;

// measurement block
constexpr uint32_t RegMeasDefault = 0x00;
constexpr uint32_t RegMeasValid = 0x04;
constexpr uint32_t RegMeasValue = 0x08;
constexpr uint32_t RegMeasInvalid = 0x0c;
constexpr uint32_t RegMeasPending = 0x10;
constexpr uint32_t RegMeasStale = 0x14;
constexpr uint32_t RegMeasRejected = 0x18;

// =============================================================================
// Memory map
// =============================================================================

constexpr uint32_t MemProgBase = 0x00000;
constexpr uint32_t MemProgChanSpan = 0x04000;
constexpr uint32_t MemProgBankSpan = 0x02000;
constexpr uint32_t MemEnvBase = 0x20000;
constexpr uint32_t MemEnvSpan = 0x08000;
constexpr uint32_t MemDescBase = 0x28000;
constexpr uint32_t MemDescSpan = 0x00200;
constexpr uint32_t MemWeightBase = 0x30000;
constexpr uint32_t MemWeightSpan = 0x02000;
constexpr uint32_t MemAddrMask = 0xfffff;

// =============================================================================
// Field access
// =============================================================================

inline uint64_t field(uint64_t word, int msb, int lsb) {
  const int width = msb - lsb + 1;
  const uint64_t mask = width >= 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1;
  return (word >> lsb) & mask;
}

inline int64_t sign_extend(uint64_t value, int width) {
  const uint64_t sign = uint64_t{1} << (width - 1);
  const uint64_t mask = width >= 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1;
  return static_cast<int64_t>(((value & mask) ^ sign) - sign);
}

const char* opcode_name(unsigned opcode);
const char* error_name(unsigned code);
bool error_code(const std::string& name, unsigned* code);
const char* state_name(unsigned state);
const char* frame_name(unsigned type);
bool frame_type(const std::string& name, unsigned* type);
uint16_t link_crc(const uint16_t* words, int count);

// =============================================================================
// Assembler
// =============================================================================

// One named field of a mnemonic line, for example {"dur", 12}.
using AsmFields = std::vector<std::pair<std::string, int64_t>>;

bool assemble(const std::string& mnemonic, const AsmFields& fields, uint64_t* word,
              std::string* error);
std::string disassemble(uint64_t word);

}  // namespace kq
