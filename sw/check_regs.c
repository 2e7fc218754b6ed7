// =============================================================================
// check_regs.c : kq_regs.h against the shared RTL package
// =============================================================================

#include "kq_regs.h"

#include <stddef.h>
#include <stdio.h>

#include "kq_pkg_values.h"

#define BITS(msb, lsb) ((UINT64_C(2) << (msb)) - (UINT64_C(1) << (lsb)))
#define ONES(width)    ((UINT64_C(1) << (width)) - 1u)

// =============================================================================
// Value pairs
// =============================================================================

struct pair {
  const char *header_name;
  const char *package_name;
  uint64_t    header;
  uint64_t    package;
};

#define ENTRY(header_name, package_name, header, package) \
  {header_name, package_name, (uint64_t)(header), (uint64_t)(package)}
#define CHECK(header, package) ENTRY(#header, #package, header, package)
#define SAME(header, name)     ENTRY(#header, #name, header, KQ_PKG_##name)
#define WIDTH(field, width) \
  ENTRY(#field " width", #width, field##_MASK >> field##_SHIFT, ONES(width))
#define FIELD(field, msb, lsb) \
  SAME(field##_SHIFT, lsb), \
  ENTRY(#field "_MASK", #msb ":" #lsb, field##_MASK, BITS(KQ_PKG_##msb, KQ_PKG_##lsb))
#define FLAG(field, bit)       FIELD(field, bit, bit)

static const struct pair pairs[] = {
    // sizes
    SAME(KQ_NUM_CHANNELS, NumChannels),
    SAME(KQ_NUM_FRAMES, NumFrames),
    SAME(KQ_NUM_INPUTS, NumInputs),
    SAME(KQ_NUM_TRIGGERS, NumTriggers),
    SAME(KQ_NUM_RESULT_BITS, NumResultBits),
    SAME(KQ_NUM_DISC_SETS, NumDiscSets),
    SAME(KQ_NUM_CORRELATORS, NumCorrelators),
    SAME(KQ_NUM_ERR_SOURCES, NumErrSources),
    SAME(KQ_PROG_DEPTH, ProgDepth),
    SAME(KQ_ENV_DEPTH, EnvDepth),
    SAME(KQ_NUM_ENV_IDS, NumEnvIds),
    SAME(KQ_WEIGHT_DEPTH, WeightDepth),
    SAME(KQ_TIME_BITS, TimeWidth),
    CHECK(KQ_TIME_MASK, ONES(KQ_PKG_TimeWidth)),

    // timing
    SAME(KQ_L_OUT, LOut),
    SAME(KQ_L_RESULT, LResult),
    SAME(KQ_L_DELIVER, LDeliver),
    SAME(KQ_L_START, LStart),
    SAME(KQ_L_SYNC, LSync),
    SAME(KQ_L_BAR, LBar),
    SAME(KQ_L_SWAP, LSwap),
    SAME(KQ_L_REG, LReg),
    SAME(KQ_L_RESET, LReset),
    SAME(KQ_L_DRAIN, LDrain),
    SAME(KQ_MIN_RO_DELAY, MinRoDelay),
    SAME(KQ_L_LINK_TX, LLinkTx),
    SAME(KQ_L_LINK_FWD, LLinkFwd),
    SAME(KQ_L_LINK_ECHO, LLinkEcho),
    SAME(KQ_L_LINK_CHECK, LLinkCheck),
    SAME(KQ_L_LINK_DELIVER, LLinkDeliver),
    SAME(KQ_L_LINK_LOAD, LLinkLoad),
    SAME(KQ_L_LINK_VALID, LLinkValid),
    SAME(KQ_L_LINK_PUSH, LLinkPush),
    SAME(KQ_L_LINK_EDGE, LLinkEdge),
    SAME(KQ_L_LINK_STOP, LLinkStop),
    SAME(KQ_L_LINK_BREAK, LLinkBreak),
    SAME(KQ_L_LINK_WAIT, LLinkWait),
    SAME(KQ_L_LINK_MIN, LLinkMin),
    SAME(KQ_L_LINK_PORT_TX, LLinkPortTx),

    // register blocks
    SAME(KQ_GLOBAL_BASE, RegGlobalBase),
    SAME(KQ_TIMEBASE_BASE, RegTimebaseBase),
    SAME(KQ_TRIG_BASE, RegTriggerBase),
    SAME(KQ_LOG_BASE, RegErrlogBase),
    SAME(KQ_ENV_BASE, RegEnvBase),
    SAME(KQ_LINK_BASE, RegLinkBase),
    SAME(KQ_CH_BASE(0), RegChannelBase),
    SAME(KQ_CH_SPAN, RegChannelSpan),
    SAME(KQ_RO_BASE(0), RegReadoutBase),
    SAME(KQ_MEAS_BASE, RegMeasBase),
    SAME(KQ_CAP_BASE, RegCaptureBase),

    // global block
    SAME(KQ_GLOBAL_ID, RegId),
    SAME(KQ_GLOBAL_VERSION, RegVersion),
    SAME(KQ_GLOBAL_SCRATCH, RegScratch),
    SAME(KQ_GLOBAL_ID_RESET, BlockId),
    SAME(KQ_GLOBAL_VERSION_RESET, BlockVersion),

    // time base and run control
    SAME(KQ_TIME_LO, RegTimeLo),
    SAME(KQ_TIME_HI, RegTimeHi),
    SAME(KQ_START_TIME_LO, RegStartTimeLo),
    SAME(KQ_START_TIME_HI, RegStartTimeHi),
    SAME(KQ_START, RegStartCmd),
    SAME(KQ_SUMMARY, RegChanSummary),
    SAME(KQ_START_CHANNELS_SHIFT, StartChanMaskLsb),
    SAME(KQ_START_ABSOLUTE_SHIFT, StartAbsoluteBit),
    SAME(KQ_START_CLEAR_SHIFT, StartClearBit),
    SAME(KQ_START_RO_CLEAR_SHIFT, StartRoClearLsb),
    WIDTH(KQ_START_CHANNELS, KQ_PKG_NumChannels),
    WIDTH(KQ_START_RO_CLEAR, KQ_PKG_NumInputs),
    WIDTH(KQ_START_ABSOLUTE, 1),
    WIDTH(KQ_START_CLEAR, 1),
    WIDTH(KQ_SUMMARY_BUSY, KQ_PKG_NumChannels),
    WIDTH(KQ_TIME_HI_BITS, KQ_PKG_TimeWidth - 32),

    // triggers
    SAME(KQ_TRIG_WIDTH(0), RegTrigWidth),
    SAME(KQ_TRIG_GLITCH(0), RegTrigGlitch),
    SAME(KQ_TRIG_LEVEL, RegTrigLevel),
    WIDTH(KQ_TRIG_LEVEL_LINES, KQ_PKG_NumTriggers),
    SAME(KQ_TRIG_SOURCE, RegTrigSource),
    SAME(KQ_TRIG_BROKEN, RegTrigBroken),
    WIDTH(KQ_TRIG_SOURCE_LINK, KQ_PKG_NumTriggers),
    WIDTH(KQ_TRIG_BROKEN_LINES, KQ_PKG_NumTriggers),

    // error log
    SAME(KQ_LOG_STATUS, RegLogStatus),
    SAME(KQ_LOG_TIME_LO, RegLogTimeLo),
    SAME(KQ_LOG_TIME_HI, RegLogTimeHi),
    SAME(KQ_LOG_INFO, RegLogInfo),
    SAME(KQ_LOG_DROPS, RegLogDrops),
    SAME(KQ_LOG_STICKY, RegLogSticky),
    SAME(KQ_IRQ_STATUS, RegIrqStatus),
    SAME(KQ_IRQ_ENABLE, RegIrqEnable),
    WIDTH(KQ_LOG_INFO_DETAIL, KQ_PKG_ErrDetailWidth),
    WIDTH(KQ_LOG_STICKY_FLAGS, KQ_PKG_NumErrSources),
    WIDTH(KQ_LOG_INFO_SOURCE, KQ_PKG_LogInfoSourceWidth),
    CHECK((KQ_PKG_NumErrSources - 1u) & ~(KQ_LOG_INFO_SOURCE_MASK >> KQ_LOG_INFO_SOURCE_SHIFT), 0),
    WIDTH(KQ_LOG_DETAIL_BIT, KQ_PKG_ResultBitWidth),
    WIDTH(KQ_LOG_DETAIL_ADDR, KQ_PKG_ProgAddrWidth),
    WIDTH(KQ_LOG_TIME_HI_BITS, KQ_PKG_TimeWidth - 32),
    CHECK(KQ_LOG_MEM_ADDR_MASK,
          BITS(KQ_PKG_MemAddrWidth - 1, KQ_PKG_MemAddrWidth - KQ_PKG_ErrDetailWidth)),

    // envelope
    SAME(KQ_ENV_COUNT, RegEnvCount),
    WIDTH(KQ_ENV_COUNT_ID, KQ_PKG_EnvIdWidth),

    // chip link
    SAME(KQ_LINK_CTRL, RegLinkCtrl),
    SAME(KQ_LINK_CMD, RegLinkCmd),
    SAME(KQ_LINK_TRIGGER, RegLinkTrigger),
    SAME(KQ_LINK_STATUS, RegLinkStatus),
    SAME(KQ_LINK_DELAY, RegLinkDelay),
    SAME(KQ_LINK_RX_LATENCY, RegLinkRxLatency),
    SAME(KQ_LINK_TRIM, RegLinkTrim),
    SAME(KQ_LINK_TRIG_LATENCY, RegLinkTrigLatency),
    SAME(KQ_LINK_BEACON_INTERVAL, RegLinkBeaconInterval),
    SAME(KQ_LINK_BEACON_TIMEOUT, RegLinkBeaconTimeout),
    SAME(KQ_LINK_ECHO_INTERVAL, RegLinkEchoInterval),
    SAME(KQ_LINK_ECHO_COUNT, RegLinkEchoCount),
    SAME(KQ_LINK_CRC_ERRORS, RegLinkCrcErrors),
    SAME(KQ_LINK_DROPS, RegLinkDrops),
    SAME(KQ_LINK_TRIG_LATENCY_RESET, LinkTrigLatencyReset),
    SAME(KQ_LINK_BEACON_INTERVAL_RESET, LinkBeaconIntervalReset),
    SAME(KQ_LINK_BEACON_TIMEOUT_RESET, LinkBeaconTimeoutReset),
    SAME(KQ_LINK_ECHO_INTERVAL_RESET, LinkEchoIntervalReset),
    SAME(KQ_LINK_ECHO_COUNT_RESET, LinkEchoCountReset),
    SAME(KQ_LINK_INTERVAL_MIN, LinkIntervalMin),
    WIDTH(KQ_LINK_TRIGGER_LINES, KQ_PKG_NumTriggers),
    WIDTH(KQ_LINK_STATUS_STATE, KQ_PKG_LinkStatusStateWidth),
    WIDTH(KQ_LINK_STATUS_SEQ, KQ_PKG_LinkSeqWidth),
    CHECK(KQ_PKG_LinkEventDepth & ~(KQ_LINK_STATUS_EVENTS_MASK >> KQ_LINK_STATUS_EVENTS_SHIFT), 0),
    WIDTH(KQ_LINK_DELAY_VALUE, KQ_PKG_LinkDelayWidth),
    WIDTH(KQ_LINK_RX_LATENCY_UP, KQ_PKG_LinkRxLatencyWidth),
    WIDTH(KQ_LINK_RX_LATENCY_DOWN, KQ_PKG_LinkRxLatencyWidth),
    WIDTH(KQ_LINK_TRIM_VALUE, KQ_PKG_LinkTrimWidth),
    SAME(KQ_LINK_STATE_DOWN, LINK_DOWN),
    SAME(KQ_LINK_STATE_MEASURING, LINK_MEASURING),
    SAME(KQ_LINK_STATE_ALIGNING, LINK_ALIGNING),
    SAME(KQ_LINK_STATE_LOCKED, LINK_LOCKED),

    // channels
    SAME(KQ_CH_CTRL, RegChCtrl),
    SAME(KQ_CH_CMD, RegChCmd),
    SAME(KQ_CH_STATUS, RegChStatus),
    SAME(KQ_CH_SKEW, RegChSkew),
    SAME(KQ_CH_SLEW, RegChSlew),
    SAME(KQ_CH_TIMEOUT, RegChTimeout),
    SAME(KQ_CH_VIOLATION, RegChViolation),
    SAME(KQ_CH_CLIP_I, RegChClipI),
    SAME(KQ_CH_CLIP_Q, RegChClipQ),
    SAME(KQ_CH_PC, RegChPc),
    SAME(KQ_CH_TIMEOUT_RESET, DefaultTimeout),
    WIDTH(KQ_CH_SKEW_SAMPLES, KQ_PKG_SkewWidth),
    WIDTH(KQ_CH_SLEW_RATE, KQ_PKG_SlewWidth),
    WIDTH(KQ_CH_PC_ADDR, KQ_PKG_ProgAddrWidth),
    WIDTH(KQ_CH_STATUS_HALT_ADDR, KQ_PKG_ProgAddrWidth),
    WIDTH(KQ_CH_STATUS_STATE, 3),
    WIDTH(KQ_CH_STATUS_HALT_CODE, 8),
    WIDTH(KQ_RULE_BIT, KQ_PKG_ResultBitWidth),

    // readout, statistics and capture
    WIDTH(KQ_STATS_SELECT_BIT, KQ_PKG_ResultBitWidth),
    WIDTH(KQ_STATS_PAIR_A, KQ_PKG_ResultBitWidth),
    WIDTH(KQ_STATS_PAIR_B, KQ_PKG_ResultBitWidth),
    WIDTH(KQ_CAP_BASE_HI_BITS, KQ_PKG_CapAddrWidth - 32),
    WIDTH(KQ_RO_WEIGHT_BASE, KQ_PKG_WeightAddrWidth),

    // memory map
    SAME(KQ_MEM_PROG_BASE, MemProgBase),
    SAME(KQ_MEM_PROG_CH_SPAN, MemProgChanSpan),
    SAME(KQ_MEM_PROG_BANK_SPAN, MemProgBankSpan),
    SAME(KQ_MEM_ENV_BASE, MemEnvBase),
    SAME(KQ_MEM_ENV_SPAN, MemEnvSpan),
    SAME(KQ_MEM_DESC_BASE, MemDescBase),
    SAME(KQ_MEM_DESC_SPAN, MemDescSpan),
    SAME(KQ_MEM_WEIGHT_BASE, MemWeightBase),
    SAME(KQ_MEM_WEIGHT_SPAN, MemWeightSpan),
    CHECK(KQ_MEM_PROG_BANK_SPAN, KQ_PKG_ProgDepth * KQ_PKG_InstrWidth / 8),
    CHECK(KQ_MEM_ENV_SPAN, KQ_PKG_EnvDepth * KQ_PKG_EnvSampleWidth / 8),
    CHECK(KQ_MEM_DESC_SPAN, KQ_PKG_NumEnvIds * 8),
    CHECK(KQ_MEM_WEIGHT_SPAN, KQ_PKG_WeightDepth * KQ_PKG_SampleWidth / 8),

    // descriptor
    WIDTH(KQ_DESC_START, KQ_PKG_EnvAddrWidth),
    WIDTH(KQ_DESC_LENGTH, KQ_PKG_EnvLenWidth),
    CHECK(KQ_DESC_STRETCH_MASK >> KQ_DESC_STRETCH_SHIFT, KQ_PKG_MaxStretch - 1),
    SAME(KQ_DESC_STRETCH_MAX, MaxStretch),
    SAME(KQ_DESC_LENGTH_MAX, EnvDepth),

    // capture record
    WIDTH(KQ_CAP_REC_STAMP, KQ_PKG_TimeWidth),
    WIDTH(KQ_CAP_REC_BIT, KQ_PKG_ResultBitWidth),
    WIDTH(KQ_CAP_REC_TAG, KQ_PKG_TagWidth),
    WIDTH(KQ_CAP_REC_INDEX, KQ_PKG_WindowWidth + 1),
    CHECK(KQ_CAP_RECORD_BYTES, 2 * KQ_PKG_CapDataWidth / 8),
    CHECK(KQ_CAP_REC_MAX_SAMPLES, KQ_PKG_CapDataWidth / KQ_PKG_SampleWidth),
    CHECK(KQ_CAP_REC_SAMPLE(0), KQ_PKG_CapDataWidth / 8),

    // instruction fields
    FIELD(KQ_INSTR_OPCODE, OpcodeMsb, OpcodeLsb),
    FLAG(KQ_INSTR_SILENT, SilentBit),
    FIELD(KQ_INSTR_FRAME, FrameMsb, FrameLsb),
    FIELD(KQ_INSTR_COND, CondModeMsb, CondModeLsb),
    FIELD(KQ_INSTR_BIT, CondBitMsb, CondBitLsb),
    FIELD(KQ_INSTR_BIT, RdoBitMsb, RdoBitLsb),
    FIELD(KQ_INSTR_ENV, EnvIdMsb, EnvIdLsb),
    FIELD(KQ_INSTR_DURATION, DurMsb, DurLsb),
    FIELD(KQ_END_DURATION, DurMsb, DurLsb),
    FIELD(KQ_STA_AMP, AmpMsb, AmpLsb),
    FIELD(KQ_STF_FREQ, FreqMsb, FreqLsb),
    FLAG(KQ_STP_ADD, StpModeBit),
    FIELD(KQ_STP_PHASE, StpPhaseMsb, StpPhaseLsb),
    FIELD(KQ_STAP_AMP, StapAmpMsb, StapAmpLsb),
    FIELD(KQ_STAP_PHASE, StapPhaseMsb, StapPhaseLsb),
    FLAG(KQ_RDO_INPUT, RdoInputBit),
    FIELD(KQ_RDO_SET, RdoDiscMsb, RdoDiscLsb),
    FIELD(KQ_RDO_RESERVED, RdoResvMsb, RdoResvLsb),
    FIELD(KQ_RDO_WINDOW, RdoWindowMsb, RdoWindowLsb),
    FIELD(KQ_WAIT_DURATION, WaitMsb, WaitLsb),
    FIELD(KQ_SYNC_TRIGGER, SyncTrigMsb, SyncTrigLsb),
    FIELD(KQ_SYNC_TIMEOUT, TimeoutMsb, TimeoutLsb),
    FIELD(KQ_BAR_MASK, BarMaskMsb, BarMaskLsb),
    FIELD(KQ_BAR_TIMEOUT, TimeoutMsb, TimeoutLsb),
    WIDTH(KQ_INSTR_DURATION, KQ_PKG_PulseDurWidth),
    WIDTH(KQ_WAIT_DURATION, KQ_PKG_WaitWidth),
    WIDTH(KQ_RDO_WINDOW, KQ_PKG_WindowWidth),
    WIDTH(KQ_STF_FREQ, KQ_PKG_FreqWidth),
    WIDTH(KQ_STA_AMP, KQ_PKG_AmpWidth),
    WIDTH(KQ_INSTR_FRAME, KQ_PKG_FrameIdWidth),
    WIDTH(KQ_SYNC_TRIGGER, KQ_PKG_TriggerIdWidth),
    WIDTH(KQ_RDO_SET, KQ_PKG_DiscSetWidth),
    WIDTH(KQ_BAR_MASK, KQ_PKG_NumChannels),
    WIDTH(KQ_SYNC_TIMEOUT, KQ_PKG_TimeoutWidth),
    CHECK(KQ_DURATION_MAX, ONES(KQ_PKG_PulseDurWidth)),
    CHECK(KQ_WAIT_DURATION_MAX, ONES(KQ_PKG_WaitWidth)),

    // opcodes and conditions
    SAME(KQ_OP_STA, OP_STA),
    SAME(KQ_OP_STF, OP_STF),
    SAME(KQ_OP_STP, OP_STP),
    SAME(KQ_OP_STAP, OP_STAP),
    SAME(KQ_OP_RDO, OP_RDO),
    SAME(KQ_OP_WAIT, OP_WAIT),
    SAME(KQ_OP_SYNC, OP_SYNC),
    SAME(KQ_OP_BAR, OP_BAR),
    SAME(KQ_OP_END, OP_END),
    SAME(KQ_COND_ALWAYS, COND_ALWAYS),
    SAME(KQ_COND_IF_SET, COND_IF_SET),
    SAME(KQ_COND_IF_CLEAR, COND_IF_CLEAR),

    // error codes
    SAME(KQ_ERR_NONE, ERR_NONE),
    SAME(KQ_ERR_ILLEGAL_OPCODE, ERR_ILLEGAL_OPCODE),
    SAME(KQ_ERR_ILLEGAL_FIELD, ERR_ILLEGAL_FIELD),
    SAME(KQ_ERR_ZERO_DURATION, ERR_ZERO_DURATION),
    SAME(KQ_ERR_ENV_RANGE, ERR_ENV_RANGE),
    SAME(KQ_ERR_SHORT_END, ERR_SHORT_END),
    SAME(KQ_ERR_FETCH_PAST_END, ERR_FETCH_PAST_END),
    SAME(KQ_ERR_QUEUE_UNDERRUN, ERR_QUEUE_UNDERRUN),
    SAME(KQ_ERR_SYNC_TIMEOUT, ERR_SYNC_TIMEOUT),
    SAME(KQ_ERR_BAR_TIMEOUT, ERR_BAR_TIMEOUT),
    SAME(KQ_ERR_BAR_MEMBER_HALTED, ERR_BAR_MEMBER_HALTED),
    SAME(KQ_ERR_SYNC_BROKEN, ERR_SYNC_BROKEN),
    SAME(KQ_ERR_COND_LATE, ERR_COND_LATE),
    SAME(KQ_ERR_COND_INVALID, ERR_COND_INVALID),
    SAME(KQ_ERR_STALE_RESULT, ERR_STALE_RESULT),
    SAME(KQ_ERR_RDO_BUSY, ERR_RDO_BUSY),
    SAME(KQ_ERR_RDO_COLLISION, ERR_RDO_COLLISION),
    SAME(KQ_ERR_RDO_UPDATE_MODE, ERR_RDO_UPDATE_MODE),
    SAME(KQ_ERR_RO_CLEAR_IN_WINDOW, ERR_RO_CLEAR_IN_WINDOW),
    SAME(KQ_ERR_RDO_CUT, ERR_RDO_CUT),
    SAME(KQ_ERR_TRIGGER_GLITCH, ERR_TRIGGER_GLITCH),
    SAME(KQ_ERR_START_TIME, ERR_START_TIME),
    SAME(KQ_ERR_START_BUSY, ERR_START_BUSY),
    SAME(KQ_ERR_START_RO_CLEAR, ERR_START_RO_CLEAR),
    SAME(KQ_ERR_START_ALIGN, ERR_START_ALIGN),
    SAME(KQ_ERR_REG_LOCKED, ERR_REG_LOCKED),
    SAME(KQ_ERR_REG_VALUE, ERR_REG_VALUE),
    SAME(KQ_ERR_MEM_LOCKED, ERR_MEM_LOCKED),
    SAME(KQ_ERR_MEM_BURST, ERR_MEM_BURST),
    SAME(KQ_ERR_SOFT_RESET, ERR_SOFT_RESET),
    SAME(KQ_ERR_CAPTURE_OVERFLOW, ERR_CAPTURE_OVERFLOW),
    SAME(KQ_ERR_CAPTURE_WRITE, ERR_CAPTURE_WRITE),
    SAME(KQ_ERR_LINK_CRC, ERR_LINK_CRC),
    SAME(KQ_ERR_LINK_FRAME, ERR_LINK_FRAME),
    SAME(KQ_ERR_LINK_ECHO, ERR_LINK_ECHO),
    SAME(KQ_ERR_LINK_RX_LOST, ERR_LINK_RX_LOST),
    SAME(KQ_ERR_LINK_BEACON, ERR_LINK_BEACON),
    SAME(KQ_ERR_LINK_TIMEOUT, ERR_LINK_TIMEOUT),
    SAME(KQ_ERR_LINK_RTT, ERR_LINK_RTT),
    SAME(KQ_ERR_LINK_LATE, ERR_LINK_LATE),
    SAME(KQ_ERR_LINK_UNLOCKED, ERR_LINK_UNLOCKED),
    SAME(KQ_ERR_LINK_EVENT_FULL, ERR_LINK_EVENT_FULL),
    SAME(KQ_ERR_LINK_TX_FULL, ERR_LINK_TX_FULL),
    SAME(KQ_ERR_LINK_GAP, ERR_LINK_GAP),
    SAME(KQ_ERR_LINK_STOP, ERR_LINK_STOP),

    // error sources
    SAME(KQ_SRC_CH(0), SRC_CH0),
    SAME(KQ_SRC_CH(1), SRC_CH1),
    SAME(KQ_SRC_CH(2), SRC_CH2),
    SAME(KQ_SRC_CH(3), SRC_CH3),
    SAME(KQ_SRC_CH(4), SRC_CH4),
    SAME(KQ_SRC_CH(5), SRC_CH5),
    SAME(KQ_SRC_CH(6), SRC_CH6),
    SAME(KQ_SRC_CH(7), SRC_CH7),
    SAME(KQ_SRC_TIMEBASE, SRC_TIMEBASE),
    SAME(KQ_SRC_TRIGGER, SRC_TRIGGER),
    SAME(KQ_SRC_REG_PORT, SRC_HOST_REG),
    SAME(KQ_SRC_MEM_PORT, SRC_HOST_MEM),
    SAME(KQ_SRC_RO(0), SRC_RO0),
    SAME(KQ_SRC_RO(1), SRC_RO1),
    SAME(KQ_SRC_MEAS, SRC_MEAS),
    SAME(KQ_SRC_CAPTURE, SRC_CAPTURE),
    SAME(KQ_SRC_LINK, SRC_LINK),

    // channel states
    SAME(KQ_STATE_IDLE, CH_IDLE),
    SAME(KQ_STATE_PRIMED, CH_PRIMED),
    SAME(KQ_STATE_RUNNING, CH_RUNNING),
    SAME(KQ_STATE_DRAINING, CH_DRAINING),
    SAME(KQ_STATE_DONE, CH_DONE),
    SAME(KQ_STATE_HALTED, CH_HALTED),
    SAME(KQ_STATE_STOPPED, CH_STOPPED),
};

// =============================================================================
// Field masks
// =============================================================================

struct field {
  const char *name;
  uint64_t    shift;
  uint64_t    mask;
};

#define MASK_OF(field) {#field, (uint64_t)(field##_SHIFT), (uint64_t)(field##_MASK)}

static const struct field fields[] = {
#include "kq_fields.inc"
};

static int contiguous(const struct field *field)
{
  uint64_t ones;

  if (field->shift > 63) return 0;
  ones = field->mask >> field->shift;
  return ones != 0 && (ones << field->shift) == field->mask && (ones & (ones + 1)) == 0;
}

// =============================================================================
// Encoders
// =============================================================================

struct part {
  uint64_t msb;
  uint64_t lsb;
  uint64_t value;
};

struct word {
  const char *name;
  uint64_t    encoded;
  struct part parts[8];
};

#define PART(name, value) {KQ_PKG_##name##Msb, KQ_PKG_##name##Lsb, (uint64_t)(value)}
#define BIT(name, value)  {KQ_PKG_##name, KQ_PKG_##name, (uint64_t)(value)}

static uint64_t assemble(const struct word *entry)
{
  const struct part *part;
  uint64_t           result = 0;
  size_t             i;

  for (i = 0; i < sizeof entry->parts / sizeof entry->parts[0]; i++) {
    part = &entry->parts[i];
    result |= (part->value << part->lsb) & BITS(part->msb, part->lsb);
  }
  return result;
}

// =============================================================================
// Main
// =============================================================================

int main(void)
{
  size_t   checks = 0;
  size_t   failed = 0;
  size_t   i;
  uint64_t word;

  // Parts left out of a list are zero and set no bit.
  const struct word words[] = {
      {"kq_sta",
       kq_sta(1, 2, KQ_COND_IF_CLEAR, 17, 33, 1000, -2),
       {PART(Opcode, KQ_PKG_OP_STA), BIT(SilentBit, 1), PART(Frame, 2), PART(CondMode, 2),
        PART(CondBit, 17), PART(EnvId, 33), PART(Dur, 1000), PART(Amp, 0xfffe)}},
      {"kq_stf",
       kq_stf(0, 3, KQ_COND_IF_SET, 31, 63, 65535, 0xabcdef1),
       {PART(Opcode, KQ_PKG_OP_STF), PART(Frame, 3), PART(CondMode, 1), PART(CondBit, 31),
        PART(EnvId, 63), PART(Dur, 65535), PART(Freq, 0xabcdef1)}},
      {"kq_stp",
       kq_stp(0, 1, KQ_COND_ALWAYS, 0, 0, 5, 1, 0x8001),
       {PART(Opcode, KQ_PKG_OP_STP), PART(Frame, 1), PART(Dur, 5), BIT(StpModeBit, 1),
        PART(StpPhase, 0x8001)}},
      {"kq_stap",
       kq_stap(1, 0, KQ_COND_ALWAYS, 0, 0, 2, -32768, 0x3fff),
       {PART(Opcode, KQ_PKG_OP_STAP), BIT(SilentBit, 1), PART(Dur, 2), PART(StapAmp, 0x2000),
        PART(StapPhase, 0x3fff)}},
      {"kq_rdo",
       kq_rdo(1, 2, 9, 5, 1, 3, 0xffffffff),
       {PART(Opcode, KQ_PKG_OP_RDO), BIT(SilentBit, 1), PART(Frame, 2), PART(RdoBit, 9),
        PART(EnvId, 5), BIT(RdoInputBit, 1), PART(RdoDisc, 3), PART(RdoWindow, 0xffffffff)}},
      {"kq_wait",
       kq_wait(KQ_WAIT_DURATION_MAX),
       {PART(Opcode, KQ_PKG_OP_WAIT), PART(Wait, ONES(KQ_PKG_WaitWidth))}},
      {"kq_sync",
       kq_sync(3, 12345),
       {PART(Opcode, KQ_PKG_OP_SYNC), PART(SyncTrig, 3), PART(Timeout, 12345)}},
      {"kq_bar",
       kq_bar(0xa5, 0x10000),
       {PART(Opcode, KQ_PKG_OP_BAR), PART(BarMask, 0xa5), PART(Timeout, 0x10000)}},
      {"kq_end", kq_end(6), {PART(Opcode, KQ_PKG_OP_END), PART(Dur, 6)}},
  };

  // constants
  for (i = 0; i < sizeof pairs / sizeof pairs[0]; i++, checks++) {
    if (pairs[i].header != pairs[i].package) {
      printf("FAIL %s = 0x%llx, %s = 0x%llx\n", pairs[i].header_name,
             (unsigned long long)pairs[i].header, pairs[i].package_name,
             (unsigned long long)pairs[i].package);
      failed++;
    }
  }

  // field masks
  for (i = 0; i < sizeof fields / sizeof fields[0]; i++, checks++) {
    if (!contiguous(&fields[i])) {
      printf("FAIL %s: mask 0x%llx does not match shift %llu\n", fields[i].name,
             (unsigned long long)fields[i].mask, (unsigned long long)fields[i].shift);
      failed++;
    }
  }

  // encoders
  for (i = 0; i < sizeof words / sizeof words[0]; i++, checks++) {
    if (words[i].encoded != assemble(&words[i])) {
      printf("FAIL %s: 0x%016llx, expected 0x%016llx\n", words[i].name,
             (unsigned long long)words[i].encoded, (unsigned long long)assemble(&words[i]));
      failed++;
    }
  }

  // STAP amplitude
  word = kq_stap(0, 0, KQ_COND_ALWAYS, 0, 0, 1, 32767, 0);
  checks++;
  if (KQ_FIELD_GET(KQ_STAP_AMP, word) != 0x1fff) {
    printf("FAIL kq_stap: amplitude 32767 gives field 0x%llx\n",
           (unsigned long long)KQ_FIELD_GET(KQ_STAP_AMP, word));
    failed++;
  }

  // descriptor, stretch stored minus one
  word = kq_desc(100, 16384, 16);
  checks++;
  if (word != UINT64_C(0x0000000f40000064)) {
    printf("FAIL kq_desc: 0x%016llx\n", (unsigned long long)word);
    failed++;
  }

  printf("%s sw_header: %zu checks, %zu failed\n", failed ? "FAIL" : "PASS", checks, failed);
  return failed ? 1 : 0;
}
