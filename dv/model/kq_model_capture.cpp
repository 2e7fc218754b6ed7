// =============================================================================
// kq_model_capture.cpp : capture records, ring pointers and registers
// =============================================================================

#include <algorithm>
#include <cstdio>

#include "kq_model.h"

namespace kq {

namespace {

// The engine has no fixed latency, so the model judges it idle only after
// this many cycles without production or port traffic. Records still
// unwritten by then were dropped.
constexpr uint64_t IdleSlack = 64;

// cycles with a burst outstanding before STATUS must read busy
constexpr uint64_t BusySlack = 3;

// cycles from a response to the WPTR or STATUS change it causes
constexpr uint64_t PointerSlack = 16;

constexpr size_t WptrHistory   = 64;
constexpr size_t RingHistory   = 16384;
constexpr size_t SentHistory   = 4096;
constexpr uint64_t DropFloor   = 28;
constexpr uint64_t AdmitWindow = 8;
constexpr uint64_t HeldMargin  = 4;
constexpr size_t DropChoices   = 64;
constexpr uint64_t LooseHeader = uint64_t{0xff} << 48;
constexpr unsigned FullStrobe  = 0xffff;

std::string hex(uint64_t value) {
  char text[24];
  snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::string words_text(const uint64_t words[4]) {
  return hex(words[0]) + " " + hex(words[1]) + " " + hex(words[2]) + " " + hex(words[3]);
}

bool record_matches(const CaptureRecord& record, const uint64_t words[4]) {
  for (int word = 0; word < 4; ++word) {
    if ((record.words[word] ^ words[word]) & record.care[word]) return false;
  }
  return true;
}

}  // namespace

// =============================================================================
// State
// =============================================================================

void Model::capture_reset_state() {
  capture_ = CaptureState();
  capture_.last_activity = cycle_;
  capture_.busy_from = cycle_;
}

bool Model::capture_idle() const {
  return capture_.bursts.empty() && !capture_.port_busy &&
         cycle_ > capture_.last_activity + IdleSlack;
}

bool Model::capture_busy() const {
  return !capture_.bursts.empty() && cycle_ >= capture_.busy_from + BusySlack;
}

// Records due this cycle, drain ends, and drops found once the engine is quiet
void Model::capture_begin() {
  CaptureState& state = capture_;
  for (auto record = state.due.begin(); record != state.due.end();) {
    if (record->made != cycle_) {
      ++record;
      continue;
    }
    const unsigned input = static_cast<unsigned>((record->words[0] >> 50) & 1);
    if (state.ctrl & 4) capture_emit(2 + input, *record);
    record = state.due.erase(record);
  }
  if (state.bursts.empty()) state.busy_from = cycle_;

  if (capture_idle()) {
    for (unsigned stream = 0; stream < state.streams.size(); ++stream) {
      capture_resolve(stream, state.streams[stream].size(), true);
    }
    capture_judge_drops();
    if (state.draining) {
      state.draining = false;
      state.wptr = 0;
      state.okay_records = 0;
      state.next_offset = 0;
      state.order_known = true;
      state.slots.clear();
      state.wptr_history.clear();
    }
  }

  state.wptr_history.emplace_back(cycle_, state.wptr);
  while (state.wptr_history.size() > WptrHistory) state.wptr_history.pop_front();
  state.rings.push_back({cycle_, state.wptr, state.rptr});
  while (state.rings.size() > RingHistory) state.rings.pop_front();
}

// Once every record is settled, each drop must have met a FIFO holding at
// least DropFloor records or a ring within two records of full. The floor
// sits four records below the FIFO's 32, because occupancy is only seen at
// the port and admission lags production by a few cycles.
void Model::capture_judge_drops() {
  CaptureState& state = capture_;
  const uint64_t ring = uint64_t{1} << state.size_log2;
  const uint64_t capacity = ring / CapRecordBytes - 1;
  for (const uint64_t made : state.drop_cycles) {
    if (state.rings.empty() || made < state.rings.front().cycle) continue;
    bool explained = false;
    for (uint64_t at = made; at <= made + AdmitWindow && !explained; ++at) {
      uint64_t queued = 0;
      for (const auto& [record_made, record_sent] : state.sent) {
        if (record_made <= at + AdmitWindow && record_sent > at) ++queued;
      }
      const CaptureRing& pointers = state.rings[std::min<uint64_t>(at - state.rings.front().cycle,
                                                                   state.rings.size() - 1)];
      const uint64_t held = ((pointers.wptr - pointers.rptr) & (ring - 1)) / CapRecordBytes;
      explained = queued >= DropFloor || held + queued + 2 >= capacity;
    }
    if (!explained) {
      errors_.push_back("capture record produced at time " + std::to_string(time_at(made)) +
                        " was dropped with fewer than " + std::to_string(DropFloor) +
                        " records queued and room in the ring");
    }
  }
  state.drop_cycles.clear();
}

void Model::capture_emit(unsigned stream, CaptureRecord record) {
  CaptureState& state = capture_;
  record.made = cycle_;
  state.last_activity = cycle_;
  // A draining engine drops every new record. A stopped one keeps what its
  // FIFO holds, so only a record beyond the FIFO and a few staging
  // registers is surely dropped.
  if (state.draining || state.stopped) {
    if (record.optional) return;
    state.drops_unsure = true;
    ++state.held_records;
    const bool sure = state.draining || state.held_records == CapFifoRecords + HeldMargin;
    if (sure && state.overflow_armed) {
      state.overflow_armed = false;
      state.overflow_seen = true;
      const uint64_t from = state.draining ? cycle_ : state.stop_cycle;
      log_event(SrcCapture, ErrCaptureOverflow, 0, time_at(from), time_at(cycle_ + PointerSlack));
    }
    return;
  }
  if (!record.optional) ++state.totals.produced;
  state.streams[stream].push_back(record);
}

// Drops of the first count records of a stream
void Model::capture_resolve(unsigned stream, size_t count, bool inferred) {
  CaptureState& state = capture_;
  std::deque<CaptureRecord>& queue = state.streams[stream];
  for (size_t index = 0; index < count && !queue.empty(); ++index) {
    const CaptureRecord record = queue.front();
    queue.pop_front();
    if (record.optional) continue;
    ++state.totals.dropped;
    if (!inferred) ++state.totals.skipped;
    state.drop_cycles.push_back(record.made);
    if (state.drops != 0xffffffffu) ++state.drops;
    state.overflow_seen = true;
    if (state.overflow_armed) {
      // The drop found first need not be the first one, so the entry may
      // come from any record still unwritten.
      uint64_t earliest = record.made;
      for (const auto& other : state.streams) {
        if (!other.empty()) earliest = std::min(earliest, other.front().made);
      }
      state.overflow_armed = false;
      log_event(SrcCapture, ErrCaptureOverflow, 0, time_at(earliest), time_);
    }
  }
}

void Model::capture_stop(const std::string& why) {
  CaptureState& state = capture_;
  ++state.totals.errors;
  if (state.stopped) return;
  state.stopped = true;
  state.stop_cycle = cycle_;
  state.held_records = 0;
  state.order_known = false;
  bool pending = false;
  for (const auto& queue : state.streams) {
    for (const CaptureRecord& record : queue) pending |= !record.optional;
  }
  if (pending) state.drops_unsure = true;
  for (auto& queue : state.streams) queue.clear();
  log_event(SrcCapture, ErrCaptureWrite, 0, time_at(cycle_ - 2), time_at(cycle_ + PointerSlack));
  notes_.push_back("capture stopped: " + why);
}

// =============================================================================
// Records from the readout
// =============================================================================

// Two samples of an open window, cut into records of eight
void Model::capture_raw_cycle(int input, const Window& window, bool last) {
  CaptureState& state = capture_;
  if (!((state.ctrl >> input) & 1)) return;
  CaptureRecord& record = state.raw[input];
  unsigned& count = state.raw_count[input];
  if (count == 0) {
    record = CaptureRecord();
    record.words[0] = time_ | uint64_t{CapKindRaw} << 48 | uint64_t(input) << 50 |
                      uint64_t{window.bit} << 51 | uint64_t{window.record_tag} << 56;
    record.words[1] = (window.samples - AdcLanes) & 0x1ffffffffull;
    record.tag = window.tag;
  }
  for (int lane = 0; lane < AdcLanes; ++lane) {
    const uint64_t sample = static_cast<uint16_t>(inputs_[input].adc[lane]);
    record.words[2 + count / 4] |= sample << (16 * (count % 4));
    ++count;
  }
  if (count == CapRecordSamples || last) {
    record.words[0] |= uint64_t{count} << 60;
    capture_emit(static_cast<unsigned>(input), record);
    count = 0;
  }
}

// A capture reset may or may not keep the partial record it meets, so the
// record is optional and only its header is compared.
void Model::capture_raw_cut(int input) {
  CaptureState& state = capture_;
  unsigned& count = state.raw_count[input];
  if (count == 0) return;
  CaptureRecord record = state.raw[input];
  record.optional = true;
  record.care[0] = LooseHeader;
  record.care[1] = record.care[2] = record.care[3] = 0;
  capture_emit(static_cast<unsigned>(input), record);
  count = 0;
}

// The time is W, or the cycle in which a cut or readout reset ended the
// window. A charge-sensing record carries zero sums.
void Model::capture_result(int input, const Window& window, uint64_t write_cycle, bool value,
                           bool invalid) {
  CaptureRecord record;
  record.words[0] = time_ | uint64_t{CapKindResult} << 48 | uint64_t(input) << 50 |
                    uint64_t{window.bit} << 51 | uint64_t{window.record_tag} << 56;
  record.words[1] = (value ? 1ull << 33 : 0) | (invalid ? 1ull << 34 : 0);
  record.words[2] = window.charge ? 0 : static_cast<uint64_t>(window.sum_i);
  record.words[3] = window.charge ? 0 : static_cast<uint64_t>(window.sum_q);
  record.tag = window.tag;
  record.made = write_cycle;
  if (window.unknown) record.care[1] = record.care[2] = record.care[3] = 0;
  if (write_cycle > cycle_) {
    capture_.due.push_back(record);
  } else if (capture_.ctrl & 4) {
    capture_emit(2 + static_cast<unsigned>(input), record);
  }
}

// =============================================================================
// Capture master port
// =============================================================================

void Model::capture_port(bool busy, bool new_address) {
  CaptureState& state = capture_;
  state.port_busy = busy;
  if (busy) state.last_activity = cycle_;
  if (!new_address) return;
  if (state.draining && cycle_ > state.reset_cycle + 1) {
    errors_.push_back("capture master presents a new address during the capture reset drain");
  }
  if (state.stopped && cycle_ > state.stop_cycle + 1) {
    errors_.push_back("capture master presents a new address after a write error");
  }
}

int Model::capture_aw(uint64_t address, unsigned length) {
  CaptureState& state = capture_;
  const uint64_t ring = uint64_t{1} << state.size_log2;
  const uint64_t bytes = CapBeatBytes * (uint64_t{length} + 1);
  const int handle = state.next_handle++;
  CaptureBurst& burst = state.bursts[handle];
  burst.address = address;
  burst.length = length;
  burst.aw_cycle = cycle_;
  ++state.totals.bursts;
  state.last_activity = cycle_;

  const uint64_t offset = address - state.base;
  if (address < state.base || offset + bytes > ring) {
    errors_.push_back("capture burst at " + hex(address) + " of " + std::to_string(length + 1) +
                      " beats leaves the ring at " + hex(state.base) + " of " + hex(ring) +
                      " bytes");
    return handle;
  }
  if (state.order_known && !state.draining && offset != state.next_offset) {
    errors_.push_back("capture burst at ring offset " + hex(offset) + ", expected " +
                      hex(state.next_offset));
  }
  state.next_offset = (offset + bytes) % ring;

  // Every record slot the burst touches must lie outside the unread part.
  for (uint64_t slot = offset & ~uint64_t{CapRecordBytes - 1}; slot < offset + bytes;
       slot += CapRecordBytes) {
    const uint64_t ahead = (slot - state.rptr) & (ring - 1);
    if (ahead > ring - 2 * CapRecordBytes) {
      errors_.push_back("capture burst at " + hex(address) + " writes ring offset " + hex(slot) +
                        " while RPTR is " + hex(state.rptr) + " and the ring is full");
      break;
    }
  }
  return handle;
}

void Model::capture_w(int handle, const uint64_t data[2], unsigned strobe) {
  const auto found = capture_.bursts.find(handle);
  if (found == capture_.bursts.end()) return;
  found->second.data.push_back({data[0], data[1]});
  found->second.strobe.push_back(strobe);
  found->second.cycles.push_back(cycle_);
}

void Model::capture_b(int handle, unsigned resp) {
  CaptureState& state = capture_;
  const auto found = state.bursts.find(handle);
  if (found == state.bursts.end()) {
    errors_.push_back("capture write response for an unknown burst");
    return;
  }
  const CaptureBurst burst = found->second;
  state.bursts.erase(found);
  state.last_activity = cycle_;
  if (burst.data.size() != burst.length + 1) {
    errors_.push_back("capture burst at " + hex(burst.address) + " answered with " +
                      std::to_string(burst.data.size()) + " beats for AWLEN " +
                      std::to_string(burst.length));
  }
  if (resp != RespOkay) {
    capture_stop("response " + std::to_string(resp) + " to the burst at " + hex(burst.address));
    return;
  }

  const uint64_t ring = uint64_t{1} << state.size_log2;
  for (size_t beat = 0; beat < burst.data.size(); ++beat) {
    const unsigned strobe = burst.strobe[beat];
    const uint64_t address = burst.address + CapBeatBytes * beat;
    if (strobe == 0) {
      ++state.totals.empty_beats;
      continue;
    }
    if (strobe != FullStrobe) {
      errors_.push_back("capture beat at " + hex(address) + " has WSTRB " + hex(strobe));
      continue;
    }
    ++state.totals.beats;
    const uint64_t offset = (address - state.base) & (ring - 1);
    CaptureSlot& slot = state.slots[offset & ~uint64_t{CapRecordBytes - 1}];
    const unsigned half = static_cast<unsigned>((offset / CapBeatBytes) & 1);
    slot.words[2 * half] = burst.data[beat][0];
    slot.words[2 * half + 1] = burst.data[beat][1];
    slot.written[half] = true;
    slot.sent = std::max(slot.sent, burst.cycles[beat]);
  }
  capture_slot_done();
}

// Records complete in ring order advance WPTR and are compared with the
// stream their header names.
void Model::capture_slot_done() {
  CaptureState& state = capture_;
  const uint64_t ring = uint64_t{1} << state.size_log2;
  while (true) {
    const auto found = state.slots.find(state.wptr);
    if (found == state.slots.end() || !found->second.written[0] || !found->second.written[1]) {
      return;
    }
    const CaptureSlot slot = found->second;
    state.slots.erase(found);
    const uint32_t offset = state.wptr;
    state.wptr = static_cast<uint32_t>((state.wptr + CapRecordBytes) % ring);
    ++state.okay_records;
    if (state.draining) continue;

    const unsigned kind = static_cast<unsigned>((slot.words[0] >> 48) & 3);
    const unsigned input = static_cast<unsigned>((slot.words[0] >> 50) & 1);
    const std::string where = "capture record at ring offset " + hex(offset) + " (" +
                              words_text(slot.words) + ")";
    if (kind != CapKindRaw && kind != CapKindResult) {
      errors_.push_back(where + " has kind " + std::to_string(kind));
      continue;
    }
    const unsigned stream = (kind == CapKindRaw ? 0 : 2) + input;
    std::deque<CaptureRecord>& queue = state.streams[stream];
    size_t index = 0;
    while (index < queue.size() && !record_matches(queue[index], slot.words)) ++index;
    if (index == queue.size()) {
      errors_.push_back(where + " matches no expected record" +
                        (queue.empty() ? std::string(", none is expected")
                                       : ", next expected " + words_text(queue.front().words)));
      continue;
    }
    capture_resolve(stream, index, false);
    const CaptureRecord record = queue.front();
    queue.pop_front();
    ++state.totals.checked;
    state.sent.emplace_back(record.made, slot.sent);
    while (state.sent.size() > SentHistory) state.sent.pop_front();
    if (record.optional) {
      ++state.totals.optional;
      notes_.push_back(where + " is an optional record");
    }
  }
}

// =============================================================================
// Registers
// =============================================================================

// Returns false when the write is refused.
bool Model::capture_write(uint32_t address, uint32_t data, RegResult* result) {
  CaptureState& state = capture_;
  const uint32_t offset = address & 0xff;
  auto refuse = [&](unsigned code) {
    result->resp = RespSlverr;
    log_event(SrcHostReg, code, address, time_at(cycle_ - LReg), time_);
    return false;
  };

  if (offset != RegCapCmd && state.draining) {
    if (!state.bursts.empty()) return refuse(ErrSoftReset);
    errors_.push_back("capture register write at " + hex(address) +
                      " meets the end of a capture reset drain, whose cycle is not defined");
    return false;
  }

  const bool lockable = offset == RegCapCtrl || offset == RegCapBaseLo ||
                        offset == RegCapBaseHi || offset == RegCapSize;
  if (lockable && state.ctrl != 0 && !capture_idle()) {
    if (capture_busy()) return refuse(ErrRegLocked);
    errors_.push_back("capture setting write at " + hex(address) +
                      " while the engine may or may not be idle");
    return false;
  }

  switch (offset) {
    case RegCapCtrl:
      if (state.ctrl == 0 && (data & 7) != 0) state.overflow_armed = true;
      state.ctrl = data & 7;
      state.ever_enabled |= state.ctrl != 0;
      return true;
    case RegCapCmd:
      if (data & 1) {
        if (!state.bursts.empty()) cover("capture_reset_in_flight");
        state.draining = true;
        state.reset_cycle = cycle_;
        state.held_records = 0;
        state.order_known = false;
        state.stopped = false;
        state.stop_cleared = true;
        state.clear_cycle = cycle_;
        state.overflow_unsure = true;
        for (const auto& queue : state.streams) {
          for (const CaptureRecord& record : queue) {
            if (!record.optional) state.drops_unsure = true;
          }
        }
        for (auto& queue : state.streams) queue.clear();
        for (int input = 0; input < NumInputs; ++input) {
          if (state.raw_count[input] != 0) capture_raw_cut(input);
        }
      }
      if (data & 2) {
        state.stopped = false;
        state.stop_cleared = true;
        state.clear_cycle = cycle_;
      }
      return true;
    case RegCapBaseLo: {
      const uint64_t base = (state.base & ~uint64_t{0xffffffff}) | data;
      if (base & ((uint64_t{1} << state.size_log2) - 1)) return refuse(ErrRegValue);
      state.base = base;
      return true;
    }
    case RegCapBaseHi: {
      const uint64_t base = (state.base & 0xffffffff) | (uint64_t{data & 0xff} << 32);
      if (base & ((uint64_t{1} << state.size_log2) - 1)) return refuse(ErrRegValue);
      state.base = base;
      return true;
    }
    case RegCapSize: {
      const unsigned size_log2 = data & 0x3f;
      if (size_log2 < CapMinSizeLog2 || size_log2 > CapMaxSizeLog2) return refuse(ErrRegValue);
      if (state.base & ((uint64_t{1} << size_log2) - 1)) return refuse(ErrRegValue);
      state.size_log2 = size_log2;
      return true;
    }
    case RegCapRptr:
      state.rptr = data;
      return true;
    case RegCapThreshold:
      state.threshold = data;
      return true;
    case RegCapDrops: {
      state.drops = 0;
      state.overflow_armed = true;
      state.overflow_unsure = true;
      bool pending = state.draining || state.stopped;
      for (const auto& queue : state.streams) {
        for (const CaptureRecord& record : queue) pending |= !record.optional;
      }
      state.drops_unsure = pending;
      return true;
    }
    default:
      return true;
  }
}

uint32_t Model::capture_read(uint32_t address, RegResult* result) {
  const CaptureState& state = capture_;
  switch (address & 0xff) {
    case RegCapCtrl:
      return state.ctrl;
    case RegCapStatus: {
      uint32_t value = state.overflow_seen ? CapStatusOverflow : 0;
      if (capture_idle()) {
        value |= CapStatusIdle;
      } else if (!capture_busy()) {
        result->care &= ~CapStatusIdle;
      }
      if (state.stopped) value |= CapStatusStopped;
      const bool stop_settling = state.stopped && cycle_ < state.stop_cycle + PointerSlack;
      const bool clear_settling = state.stop_cleared && cycle_ < state.clear_cycle + PointerSlack;
      if (stop_settling || clear_settling) result->care &= ~CapStatusStopped;
      bool pending = state.overflow_unsure || state.drops_unsure;
      for (const auto& queue : state.streams) {
        for (const CaptureRecord& record : queue) pending |= !record.optional;
      }
      if (pending) result->care &= ~CapStatusOverflow;
      return value;
    }
    case RegCapBaseLo:
      return static_cast<uint32_t>(state.base);
    case RegCapBaseHi:
      return static_cast<uint32_t>(state.base >> 32);
    case RegCapSize:
      return state.size_log2;
    case RegCapWptr:
      if (state.draining) {
        result->care = 0;
        return 0;
      }
      for (const auto& [cycle, wptr] : state.wptr_history) {
        if (cycle + PointerSlack >= cycle_ && wptr != state.wptr) result->choices.push_back(wptr);
      }
      return state.wptr;
    case RegCapRptr:
      return state.rptr;
    case RegCapThreshold:
      return state.threshold;
    case RegCapDrops: {
      if (state.drops_unsure) {
        result->care = 0;
        return state.drops;
      }
      size_t pending = 0;
      for (const auto& queue : state.streams) {
        for (const CaptureRecord& record : queue) pending += record.optional ? 0 : 1;
      }
      if (pending > DropChoices) {
        result->care = 0;
      } else {
        for (size_t extra = 1; extra <= pending; ++extra) {
          result->choices.push_back(static_cast<uint32_t>(
              std::min<uint64_t>(uint64_t{state.drops} + extra, 0xffffffffu)));
        }
      }
      return state.drops;
    }
    default:
      return 0;
  }
}

// The threshold, overflow and error causes follow the engine's own timing.
unsigned Model::capture_irq_unknown() const { return capture_.ever_enabled ? 0x38u : 0u; }

}  // namespace kq
