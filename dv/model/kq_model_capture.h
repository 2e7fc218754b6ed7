// =============================================================================
// kq_model_capture.h : capture engine state of the model
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

namespace kq {

// =============================================================================
// Register map and record layout
// =============================================================================

constexpr uint32_t RegCapBase      = 0x4000;
constexpr uint32_t RegCapCtrl      = 0x00;
constexpr uint32_t RegCapCmd       = 0x04;
constexpr uint32_t RegCapStatus    = 0x08;
constexpr uint32_t RegCapBaseLo    = 0x0c;
constexpr uint32_t RegCapBaseHi    = 0x10;
constexpr uint32_t RegCapSize      = 0x14;
constexpr uint32_t RegCapWptr      = 0x18;
constexpr uint32_t RegCapRptr      = 0x1c;
constexpr uint32_t RegCapThreshold = 0x20;
constexpr uint32_t RegCapDrops     = 0x24;

constexpr unsigned CapStatusIdle     = 1;
constexpr unsigned CapStatusStopped  = 2;
constexpr unsigned CapStatusOverflow = 4;

constexpr unsigned CapKindRaw       = 1;
constexpr unsigned CapKindResult    = 2;
constexpr unsigned CapRecordBytes   = 32;
constexpr unsigned CapBeatBytes     = 16;
constexpr unsigned CapRecordSamples = 8;
constexpr unsigned CapMinSizeLog2   = 12;
constexpr unsigned CapMaxSizeLog2   = 32;
constexpr unsigned CapMaxBeats      = 16;
constexpr unsigned CapMaxBursts     = 4;
constexpr unsigned CapTagCount      = 16;
constexpr uint64_t CapFifoRecords   = 32;
constexpr uint64_t CapStageRecords  = 8;

// =============================================================================
// State
// =============================================================================

// One record as the model expects it. Bits clear in care are not compared.
struct CaptureRecord {
  uint64_t words[4] = {};
  uint64_t care[4] = {~uint64_t{0}, ~uint64_t{0}, ~uint64_t{0}, ~uint64_t{0}};
  unsigned stream = 0;  // raw 0, raw 1, result 0, result 1
  uint64_t tag = 0;
  uint64_t made = 0;  // cycle in which the record completes
};

struct CaptureBurst {
  uint64_t address = 0;
  unsigned length = 0;
  uint64_t aw_cycle = 0;
  std::vector<std::array<uint64_t, 2>> data;
  std::vector<unsigned> strobe;
  std::vector<uint64_t> cycles;
};

struct CaptureSlot {
  uint64_t words[4] = {};
  bool written[2] = {};
};

// Admitted record on its way through the staging queue and the FIFO
struct CaptureHeld {
  uint64_t admitted;
  uint64_t header;  // cycle in which the staging queue writes its header
};

// Engine state of one cycle, for settings judged in C + 1
struct CaptureView {
  uint64_t cycle;
  bool idle;
  bool draining;
  bool enabled;  // any CTRL enable before this cycle's write
};

struct CaptureTotals {
  uint64_t produced = 0;
  uint64_t checked = 0;
  uint64_t optional = 0;
  uint64_t dropped = 0;
  uint64_t skipped = 0;
  uint64_t discarded = 0;  // admitted records a drain threw away
  uint64_t bursts = 0;
  uint64_t beats = 0;
  uint64_t empty_beats = 0;
  uint64_t errors = 0;
};

struct CaptureState {
  // registers
  unsigned ctrl = 0;
  bool results_on = false;  // CTRL bit 2 for the results of this cycle
  uint64_t base = 0;
  unsigned size_log2 = CapMinSizeLog2;
  unsigned admit_size_log2 = CapMinSizeLog2;  // SIZE as admission counts it, from C + 2
  uint32_t rptr = 0;
  uint32_t threshold = 0;
  uint32_t drops = 0;
  std::deque<uint64_t> drops_shown;  // cycles from which each drop shows
  uint64_t overflow_clear = ~uint64_t{0};
  bool overflow_seen = false;
  bool overflow_logged = false;            // a drop was logged since the last clear
  std::deque<uint64_t> drop_cycles;        // cycles of drops not yet decided for the log
  uint64_t enable_rise = ~uint64_t{0};     // cycle an enable from none reached CTRL

  // interrupt causes, with the register values as the RTL holds them
  std::deque<uint64_t> overflow_cause_due;
  std::deque<uint64_t> error_cause_due;
  std::deque<std::pair<uint64_t, uint32_t>> held_history;  // cycle, held bytes
  uint32_t cause_rptr = 0;
  uint32_t cause_threshold = 0;
  uint32_t threshold_before = 0;

  // engine
  bool stopped = false;
  uint64_t stop_cycle = 0;
  bool draining = false;      // capture reset drain, from C + 3
  bool error_draining = false;  // error drain, from e + 1
  uint64_t drain_from = 0;      // first cycle of the capture reset drain
  uint64_t drain_end = ~uint64_t{0};
  bool order_known = true;  // bursts follow each other through the ring
  uint64_t next_offset = 0;
  uint64_t admit_offset = 0;  // ring slot of the next admitted record
  uint32_t wptr = 0;
  std::deque<std::pair<uint64_t, uint32_t>> rptr_writes;  // cycle applied, value
  uint32_t rptr_admit = 0;
  uint64_t last_header = 0;
  bool header_written = false;
  bool w_offer_odd = false;
  std::deque<CaptureView> views;

  // records
  std::vector<CaptureRecord> due;
  std::deque<CaptureRecord> expected;  // admitted, in ring order
  std::deque<CaptureHeld> held;
  std::array<CaptureRecord, 2> raw;
  std::array<unsigned, 2> raw_count = {};
  std::array<uint64_t, 2> raw_first = {};  // ADC cycle of the open record's first sample
  std::map<int, CaptureBurst> bursts;
  std::map<uint64_t, CaptureSlot> slots;
  int next_handle = 1;
  CaptureTotals totals;
};

}  // namespace kq
