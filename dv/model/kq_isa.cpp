// =============================================================================
// kq_isa.cpp : instruction assembler, disassembler and names
// =============================================================================

#include "kq_isa.h"

#include <cstdio>
#include <map>
#include <set>

namespace kq {

// =============================================================================
// Names
// =============================================================================

namespace {

const std::map<unsigned, const char*>& error_names() {
  static const std::map<unsigned, const char*> names = {
      {ErrNone, "NONE"},
      {ErrIllegalOpcode, "ILLEGAL_OPCODE"},
      {ErrIllegalField, "ILLEGAL_FIELD"},
      {ErrZeroDuration, "ZERO_DURATION"},
      {ErrEnvRange, "ENV_RANGE"},
      {ErrShortEnd, "SHORT_END"},
      {ErrFetchPastEnd, "FETCH_PAST_END"},
      {ErrQueueUnderrun, "QUEUE_UNDERRUN"},
      {ErrSyncTimeout, "SYNC_TIMEOUT"},
      {ErrBarTimeout, "BAR_TIMEOUT"},
      {ErrBarMemberHalted, "BAR_MEMBER_HALTED"},
      {ErrSyncBroken, "SYNC_BROKEN"},
      {ErrCondLate, "COND_LATE"},
      {ErrCondInvalid, "COND_INVALID"},
      {ErrStaleResult, "STALE_RESULT"},
      {ErrRdoBusy, "RDO_BUSY"},
      {ErrRdoCollision, "RDO_COLLISION"},
      {ErrRdoUpdateMode, "RDO_UPDATE_MODE"},
      {ErrRoClearInWindow, "RO_CLEAR_IN_WINDOW"},
      {ErrRdoCut, "RDO_CUT"},
      {ErrTriggerGlitch, "TRIGGER_GLITCH"},
      {ErrStartTime, "START_TIME"},
      {ErrStartBusy, "START_BUSY"},
      {ErrStartRoClear, "START_RO_CLEAR"},
      {ErrStartAlign, "START_ALIGN"},
      {ErrRegLocked, "REG_LOCKED"},
      {ErrRegValue, "REG_VALUE"},
      {ErrMemLocked, "MEM_LOCKED"},
      {ErrMemBurst, "MEM_BURST"},
      {ErrSoftReset, "SOFT_RESET"},
      {ErrCaptureOverflow, "CAPTURE_OVERFLOW"},
      {ErrCaptureWrite, "CAPTURE_WRITE"},
      {ErrLinkCrc, "LINK_CRC"},
      {ErrLinkFrame, "LINK_FRAME"},
      {ErrLinkEcho, "LINK_ECHO"},
      {ErrLinkRxLost, "LINK_RX_LOST"},
      {ErrLinkBeacon, "LINK_BEACON"},
      {ErrLinkTimeout, "LINK_TIMEOUT"},
      {ErrLinkRtt, "LINK_RTT"},
      {ErrLinkLate, "LINK_LATE"},
      {ErrLinkUnlocked, "LINK_UNLOCKED"},
      {ErrLinkEventFull, "LINK_EVENT_FULL"},
      {ErrLinkTxFull, "LINK_TX_FULL"},
      {ErrLinkGap, "LINK_GAP"},
      {ErrLinkStop, "LINK_STOP"},
  };
  return names;
}

}  // namespace

const char* opcode_name(unsigned opcode) {
  static const char* const names[] = {"ILLEGAL", "STA",  "STF", "STP", "STAP",
                                      "RDO",     "WAIT", "SYNC", "BAR", "END"};
  return opcode <= OpEnd ? names[opcode] : "ILLEGAL";
}

const char* error_name(unsigned code) {
  const auto found = error_names().find(code);
  return found == error_names().end() ? "UNKNOWN" : found->second;
}

bool error_code(const std::string& name, unsigned* code) {
  for (const auto& [value, text] : error_names()) {
    if (name == text) {
      *code = value;
      return true;
    }
  }
  return false;
}

const char* state_name(unsigned state) {
  static const char* const names[] = {"IDLE", "PRIMED", "RUNNING", "DRAINING",
                                      "DONE", "HALTED", "STOPPED", "UNKNOWN"};
  return names[state < 7 ? state : 7];
}

const char* frame_name(unsigned type) {
  static const char* const names[] = {"NONE", "BEACON", "ECHO_REQ", "ECHO_RSP", "TRIGGER"};
  return type <= FrameTrigger ? names[type] : "UNKNOWN";
}

bool frame_type(const std::string& name, unsigned* type) {
  for (unsigned value = FrameBeacon; value <= FrameTrigger; ++value) {
    if (name == frame_name(value)) {
      *type = value;
      return true;
    }
  }
  return false;
}

// CRC-16 of the frame words, most significant bit first
uint16_t link_crc(const uint16_t* words, int count) {
  unsigned crc = LinkCrcInit;
  for (int index = 0; index < count; ++index) {
    for (int bit = 15; bit >= 0; --bit) {
      const unsigned in = (words[index] >> bit) & 1;
      const unsigned top = (crc >> 15) & 1;
      crc = (crc << 1) & 0xffff;
      if (in ^ top) crc ^= LinkCrcPoly;
    }
  }
  return static_cast<uint16_t>(crc);
}

// =============================================================================
// Assembler
// =============================================================================

namespace {

struct Slot {
  int msb;
  int lsb;
  bool is_signed;
};

bool place(uint64_t* word, const std::string& name, int64_t value, const Slot& slot,
           std::string* error) {
  const int width = slot.msb - slot.lsb + 1;
  const int64_t low = slot.is_signed ? -(int64_t{1} << (width - 1)) : 0;
  const int64_t high = slot.is_signed ? (int64_t{1} << (width - 1)) - 1
                                      : static_cast<int64_t>((uint64_t{1} << width) - 1);
  if (value < low || value > high) {
    *error = name + " out of range";
    return false;
  }
  const uint64_t mask = (uint64_t{1} << width) - 1;
  *word |= (static_cast<uint64_t>(value) & mask) << slot.lsb;
  return true;
}

const std::map<std::string, unsigned>& mnemonics() {
  static const std::map<std::string, unsigned> table = {
      {"sta", OpSta},   {"stf", OpStf},   {"stp", OpStp}, {"stap", OpStap}, {"rdo", OpRdo},
      {"wait", OpWait}, {"sync", OpSync}, {"bar", OpBar}, {"end", OpEnd},
  };
  return table;
}

// Field slots per opcode. STAP amplitude is given as the full 16-bit A and
// placed as A >> 2 after a check that bits 1:0 are clear.
std::map<std::string, Slot> slots_for(unsigned opcode) {
  std::map<std::string, Slot> slots;
  const bool pulse = opcode >= OpSta && opcode <= OpStap;
  if (pulse || opcode == OpRdo) {
    slots["silent"] = {59, 59, false};
    slots["frame"] = {58, 57, false};
    slots["bit"] = {54, 50, false};
    slots["env"] = {49, 44, false};
  }
  if (pulse) {
    slots["cond"] = {56, 55, false};
    slots["dur"] = {43, 28, false};
  }
  switch (opcode) {
    case OpSta:
      slots["amp"] = {15, 0, true};
      break;
    case OpStf:
      slots["freq"] = {27, 0, false};
      break;
    case OpStp:
      slots["add"] = {16, 16, false};
      slots["phase"] = {15, 0, false};
      break;
    case OpStap:
      slots["amp"] = {27, 14, true};
      slots["phase"] = {13, 0, false};
      break;
    case OpRdo:
      slots["input"] = {43, 43, false};
      slots["set"] = {42, 41, false};
      slots["window"] = {31, 0, false};
      break;
    case OpWait:
      slots["dur"] = {43, 0, false};
      break;
    case OpSync:
      slots["trig"] = {33, 32, false};
      slots["timeout"] = {31, 0, false};
      break;
    case OpBar:
      slots["mask"] = {39, 32, false};
      slots["timeout"] = {31, 0, false};
      break;
    case OpEnd:
      slots["dur"] = {43, 28, false};
      break;
    default:
      break;
  }
  return slots;
}

}  // namespace

bool assemble(const std::string& mnemonic, const AsmFields& fields, uint64_t* word,
              std::string* error) {
  *word = 0;

  // raw word
  if (mnemonic == "raw") {
    for (const auto& [name, value] : fields) {
      if (name != "value") {
        *error = "raw takes only value=";
        return false;
      }
      *word = static_cast<uint64_t>(value);
    }
    return true;
  }

  const auto found = mnemonics().find(mnemonic);
  if (found == mnemonics().end()) {
    *error = "unknown mnemonic " + mnemonic;
    return false;
  }
  unsigned opcode = found->second;
  const auto slots = slots_for(opcode);

  // defaults
  std::map<std::string, int64_t> values;
  if (slots.count("dur")) values["dur"] = opcode == OpEnd ? LSwap : 1;
  if (slots.count("window")) values["window"] = 1;

  uint64_t extra = 0;
  for (const auto& [name, value] : fields) {
    if (name == "or") {
      extra |= static_cast<uint64_t>(value);
    } else if (name == "op") {
      opcode = static_cast<unsigned>(value) & 0xf;
    } else if (slots.count(name)) {
      values[name] = value;
    } else {
      *error = "field " + name + " is not valid for " + mnemonic;
      return false;
    }
  }

  uint64_t result = static_cast<uint64_t>(opcode) << 60;
  for (const auto& [name, value] : values) {
    int64_t placed = value;
    if (found->second == OpStap && name == "amp") {
      if (value & 3) {
        *error = "stap amp must be a multiple of 4";
        return false;
      }
      placed = value >> 2;
    }
    if (!place(&result, name, placed, slots.at(name), error)) return false;
  }
  *word = result | extra;
  return true;
}

std::string disassemble(uint64_t word) {
  char text[160];
  const unsigned opcode = static_cast<unsigned>(field(word, 63, 60));
  const unsigned silent = static_cast<unsigned>(field(word, 59, 59));
  const unsigned frame = static_cast<unsigned>(field(word, 58, 57));
  const unsigned cond = static_cast<unsigned>(field(word, 56, 55));
  const unsigned bit = static_cast<unsigned>(field(word, 54, 50));
  const unsigned env = static_cast<unsigned>(field(word, 49, 44));
  const unsigned duration = static_cast<unsigned>(field(word, 43, 28));
  switch (opcode) {
    case OpSta:
      snprintf(text, sizeof text, "sta amp=%lld silent=%u frame=%u cond=%u bit=%u env=%u dur=%u",
               static_cast<long long>(sign_extend(field(word, 15, 0), 16)), silent, frame, cond,
               bit, env, duration);
      break;
    case OpStf:
      snprintf(text, sizeof text, "stf freq=0x%07llx silent=%u frame=%u cond=%u bit=%u env=%u dur=%u",
               static_cast<unsigned long long>(field(word, 27, 0)), silent, frame, cond, bit, env,
               duration);
      break;
    case OpStp:
      snprintf(text, sizeof text,
               "stp phase=0x%04llx add=%llu silent=%u frame=%u cond=%u bit=%u env=%u dur=%u",
               static_cast<unsigned long long>(field(word, 15, 0)),
               static_cast<unsigned long long>(field(word, 16, 16)), silent, frame, cond, bit, env,
               duration);
      break;
    case OpStap:
      snprintf(text, sizeof text,
               "stap amp=%lld phase=0x%04llx silent=%u frame=%u cond=%u bit=%u env=%u dur=%u",
               static_cast<long long>(sign_extend(field(word, 27, 14), 14) * 4),
               static_cast<unsigned long long>(field(word, 13, 0)), silent, frame, cond, bit, env,
               duration);
      break;
    case OpRdo:
      snprintf(text, sizeof text, "rdo window=%llu input=%llu set=%llu silent=%u frame=%u bit=%u env=%u",
               static_cast<unsigned long long>(field(word, 31, 0)),
               static_cast<unsigned long long>(field(word, 43, 43)),
               static_cast<unsigned long long>(field(word, 42, 41)), silent, frame, bit, env);
      break;
    case OpWait:
      snprintf(text, sizeof text, "wait dur=%llu", static_cast<unsigned long long>(field(word, 43, 0)));
      break;
    case OpSync:
      snprintf(text, sizeof text, "sync trig=%llu timeout=%llu",
               static_cast<unsigned long long>(field(word, 33, 32)),
               static_cast<unsigned long long>(field(word, 31, 0)));
      break;
    case OpBar:
      snprintf(text, sizeof text, "bar mask=0x%02llx timeout=%llu",
               static_cast<unsigned long long>(field(word, 39, 32)),
               static_cast<unsigned long long>(field(word, 31, 0)));
      break;
    case OpEnd:
      snprintf(text, sizeof text, "end dur=%u", duration);
      break;
    default:
      snprintf(text, sizeof text, "raw value=0x%016llx", static_cast<unsigned long long>(word));
      break;
  }
  return text;
}

}  // namespace kq
