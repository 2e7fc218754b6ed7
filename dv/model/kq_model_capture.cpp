// =============================================================================
// kq_model_capture.cpp : capture records, ring pointers and registers
// =============================================================================

#include <algorithm>
#include <cstdio>

#include "kq_model.h"

namespace kq {

namespace {

constexpr size_t ViewHistory  = 8;
constexpr unsigned FullStrobe = 0xffff;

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

void Model::capture_reset_state() { capture_ = CaptureState(); }

// A capture reset accepted in C drains from C + 3 and keeps STATUS busy
// from C + 2.
bool Model::capture_reset_due(uint64_t effect) const {
  for (const PendingWrite& write : pending_writes_) {
    if (write.effect_cycle == effect && write.address == RegCapBase + RegCapCmd &&
        write.strobe == 0xf && (write.data & 1)) {
      return true;
    }
  }
  return false;
}

// STATUS idle of this cycle, before the apply of this cycle's writes
bool Model::capture_idle_now() const {
  const CaptureState& state = capture_;
  if (state.draining || state.error_draining) return false;
  if (capture_reset_due(cycle_) || capture_reset_due(cycle_ + 1)) return false;

  // A raw record is open from two cycles after its first sample until the
  // cycle it completes.
  for (int input = 0; input < NumInputs; ++input) {
    if (state.raw_count[input] != 0 && cycle_ >= state.raw_first[input] + 2) return false;
  }
  for (const CaptureRecord& record : state.due) {
    if (record.stream < NumInputs && record.made == cycle_) return false;
  }
  for (const CaptureRecord& record : state.expected) {
    if (record.made < cycle_) return false;
  }
  return true;
}

const CaptureView& Model::capture_view(uint64_t cycle) {
  for (const CaptureView& view : capture_.views) {
    if (view.cycle == cycle) return view;
  }
  errors_.push_back("model: no capture state kept for cycle " + std::to_string(cycle));
  static const CaptureView none{0, true, false, false};
  return none;
}

// Settings are judged in C + 1. CTRL also takes effect there, so raw
// capture enabled while a window is open starts with the sample of C + 1.
void Model::capture_begin() {
  CaptureState& state = capture_;
  capture_causes();

  // A DROPS write or an enable from none, accepted in C, clears the
  // overflow bit in C + 2, ahead of the drops that show in that cycle.
  bool drops_clear = false;
  for (const PendingWrite& write : pending_writes_) {
    if (write.effect_cycle == cycle_ + 1 && write.address == RegCapBase + RegCapDrops &&
        write.strobe == 0xf && !capture_view(cycle_ - 1).draining) {
      state.drops = 0;
      state.overflow_seen = false;
      drops_clear = true;
    }
  }
  if (state.overflow_clear == cycle_) state.overflow_seen = false;

  // The first drop after a clear is logged. The clear reaches its register
  // in C + 1, where it meets the drops of records that complete in C, so the
  // log is decided for cycle x = t + 1 of a drop in t, one cycle late.
  const uint64_t decided = cycle_ - 1;
  bool dropped = false;
  while (!state.drop_cycles.empty() && state.drop_cycles.front() + 1 <= decided) {
    dropped |= state.drop_cycles.front() + 1 == decided;
    state.drop_cycles.pop_front();
  }
  const bool rearmed = drops_clear || state.enable_rise == decided;
  const bool seen = state.overflow_logged && !rearmed;
  if (dropped && !seen) {
    log_event(SrcCapture, ErrCaptureOverflow, 0, time_at(decided), time_at(decided));
  }
  state.overflow_logged = seen || dropped;
  while (!state.drops_shown.empty() && state.drops_shown.front() <= cycle_) {
    if (state.drops != 0xffffffffu) ++state.drops;
    state.overflow_seen = true;
    state.drops_shown.pop_front();
  }

  state.views.push_back(
      {cycle_, capture_idle_now(), state.draining || state.error_draining, state.ctrl != 0});
  while (state.views.size() > ViewHistory) state.views.pop_front();

  // Bit 2 reaches the results one cycle after the other enables, so a
  // result written in C + 1 still sees the value before the write.
  state.results_on = (state.ctrl & 4) != 0;

  for (const PendingWrite& write : pending_writes_) {
    if (write.effect_cycle != cycle_ + LReg - 1 || write.address != RegCapBase + RegCapCtrl ||
        write.strobe != 0xf) {
      continue;
    }
    const CaptureView& view = state.views.back();
    if (view.draining || (state.ctrl != 0 && !view.idle)) continue;
    if (state.ctrl == 0 && (write.data & 7) != 0) {
      state.overflow_clear = cycle_ + 1;
      state.enable_rise = cycle_;
    }
    const unsigned before = state.ctrl;
    state.ctrl = write.data & 7;

    // A raw stream turned off takes no sample from C + 1 on, and its open
    // record completes in C + 2 with the samples it holds.
    for (int input = 0; input < NumInputs; ++input) {
      const bool off = ((before >> input) & 1) && !((state.ctrl >> input) & 1);
      if (!off || state.raw_count[input] == 0) continue;
      CaptureRecord record = state.raw[input];
      record.words[0] |= uint64_t{state.raw_count[input]} << 60;
      capture_emit(static_cast<unsigned>(input), record, cycle_ + 1);
      state.raw_count[input] = 0;
      cover("capture_raw_stream_off");
    }
  }
}

void Model::capture_emit(unsigned stream, CaptureRecord record, uint64_t made) {
  record.stream = stream;
  record.made = made;
  capture_.due.push_back(record);
}

// Records that complete in this cycle, in source order, after the W channel
// of this cycle has freed its records
void Model::capture_admit() {
  CaptureState& state = capture_;

  // A SIZE write accepted in C counts for admission from C + 2, one cycle
  // before the model applies it to the register.
  for (const PendingWrite& write : pending_writes_) {
    if (write.effect_cycle != cycle_ + 1 || write.address != RegCapBase + RegCapSize ||
        !write.judged || write.refusal != ErrNone) {
      continue;
    }
    const CaptureView& view = capture_view(cycle_ - 1);
    const unsigned size_log2 = write.data & 0x3f;
    if (view.draining || (view.enabled && !view.idle)) continue;
    if (size_log2 < CapMinSizeLog2 || size_log2 > CapMaxSizeLog2) continue;
    if (state.base & ((uint64_t{1} << size_log2) - 1)) continue;
    state.admit_size_log2 = size_log2;
  }

  const uint64_t ring = uint64_t{1} << state.admit_size_log2;
  auto room = [&](uint32_t rptr) {
    return (rptr - state.admit_offset - CapRecordBytes) & (ring - 1);
  };
  while (!state.rptr_writes.empty() && state.rptr_writes.front().first < cycle_) {
    const uint32_t rptr = state.rptr_writes.front().second;
    if (room(rptr) < room(state.rptr_admit)) cover("capture_rptr_room_shrinks");
    state.rptr_admit = rptr;
    state.rptr_writes.pop_front();
  }

  std::vector<CaptureRecord> now;
  for (auto record = state.due.begin(); record != state.due.end();) {
    if (record->made == cycle_) {
      now.push_back(*record);
      record = state.due.erase(record);
    } else {
      ++record;
    }
  }
  std::stable_sort(now.begin(), now.end(), [](const CaptureRecord& a, const CaptureRecord& b) {
    return a.stream < b.stream;
  });

  for (const CaptureRecord& record : now) {
    if (record.stream >= NumInputs && !state.results_on) continue;
    ++state.totals.produced;

    // Records queued when a write error comes are thrown away uncounted.
    if (state.stopped && state.stop_cycle == cycle_) {
      ++state.totals.discarded;
      continue;
    }
    const bool accepting = !state.draining && !state.stopped && !state.error_draining &&
                           state.drain_end != cycle_ && state.drain_end + 1 != cycle_;
    size_t staged = 0;
    for (const CaptureHeld& held : state.held) {
      if (held.admitted == cycle_ || (held.admitted < cycle_ && held.header >= cycle_)) ++staged;
    }
    const bool room = state.held.size() < CapFifoRecords && staged < CapStageRecords;
    const bool slot = ((state.admit_offset + CapRecordBytes - state.rptr_admit) & (ring - 1)) != 0;
    if (!accepting || !room || !slot) {
      ++state.totals.dropped;
      state.drops_shown.push_back(cycle_ + 2);
      state.overflow_cause_due.push_back(cycle_ + 3);
      state.drop_cycles.push_back(cycle_);
      continue;
    }

    const uint64_t header =
        std::max(cycle_ + 1, state.header_written ? state.last_header + 2 : cycle_ + 1);
    state.last_header = header;
    state.header_written = true;
    state.held.push_back({cycle_, header});
    state.expected.push_back(record);
    state.admit_offset = (state.admit_offset + CapRecordBytes) & (ring - 1);
  }
}

// The drain ends once nothing is outstanding and throws away what the
// staging queue and the FIFO still hold. A capture reset also empties the
// ring.
void Model::capture_drain_done() {
  CaptureState& state = capture_;
  state.drain_end = cycle_;
  if (state.draining && cycle_ == state.drain_from) {
    for (const CaptureHeld& held : state.held) {
      if (held.header + 1 == cycle_) cover("capture_drain_end_payload");
    }
  }
  state.totals.discarded += state.expected.size();
  state.expected.clear();
  state.held.clear();
  state.slots.clear();
  state.header_written = false;
  state.w_offer_odd = false;
  if (state.draining) {
    state.draining = false;
    state.wptr = 0;
    state.rptr = 0;
    state.rptr_admit = 0;
    state.cause_rptr = 0;
    state.rptr_writes.clear();
  }
  state.error_draining = false;
  state.admit_offset = state.wptr;
  state.next_offset = state.wptr;
  state.order_known = true;
}

void Model::capture_stop(const std::string& why) {
  CaptureState& state = capture_;
  ++state.totals.errors;
  if (state.stopped) return;
  state.stopped = true;
  state.stop_cycle = cycle_;
  state.error_draining = true;
  state.order_known = false;
  state.error_cause_due.push_back(cycle_ + 2);
  log_event(SrcCapture, ErrCaptureWrite, 0);
  notes_.push_back("capture stopped: " + why);
}

// =============================================================================
// Records from the readout
// =============================================================================

// Two samples of an open window, cut into records of eight. A raw record
// completes one cycle after its last sample.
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
    state.raw_first[input] = cycle_;
  }
  for (int lane = 0; lane < AdcLanes; ++lane) {
    const uint64_t sample = static_cast<uint16_t>(inputs_[input].adc[lane]);
    record.words[2 + count / 4] |= sample << (16 * (count % 4));
    ++count;
  }
  if (count == CapRecordSamples || last) {
    record.words[0] |= uint64_t{count} << 60;
    capture_emit(static_cast<unsigned>(input), record, cycle_ + 1);
    count = 0;
  }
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
  if (window.unknown) record.care[1] = record.care[2] = record.care[3] = 0;
  capture_emit(NumInputs + static_cast<unsigned>(input), record, write_cycle);
}

// =============================================================================
// Capture master port
// =============================================================================

void Model::capture_port(bool busy, bool new_address, bool w_offer) {
  CaptureState& state = capture_;

  // A record leaves the count of held records when its second beat is
  // first offered.
  if (w_offer) {
    if (state.w_offer_odd && !state.held.empty()) state.held.pop_front();
    state.w_offer_odd = !state.w_offer_odd;
  }

  const bool drain_running = state.draining || (state.error_draining && cycle_ > state.stop_cycle);
  if (drain_running && !busy) capture_drain_done();
  capture_admit();

  if (!new_address) return;
  if (state.draining) {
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

  // Every record slot the burst touches must belong to an admitted record
  // not yet written. The slot is judged against the admitted records, not
  // against RPTR, because a host may write RPTR ahead of WPTR after the
  // admission found the slot free.
  const uint64_t owned = CapRecordBytes * state.expected.size();
  for (uint64_t slot = offset & ~uint64_t{CapRecordBytes - 1}; slot < offset + bytes;
       slot += CapRecordBytes) {
    if (((slot - state.wptr) & (ring - 1)) >= owned) {
      errors_.push_back("capture burst at " + hex(address) + " writes ring offset " + hex(slot) +
                        ", which holds no admitted record (WPTR " + hex(state.wptr) + ", RPTR " +
                        hex(state.rptr) + ")");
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
  if (burst.data.size() != burst.length + 1) {
    errors_.push_back("capture burst at " + hex(burst.address) + " answered with " +
                      std::to_string(burst.data.size()) + " beats for AWLEN " +
                      std::to_string(burst.length));
  }
  if (resp != RespOkay) {
    capture_stop("response " + std::to_string(resp) + " to the burst at " + hex(burst.address));
    return;
  }

  // A response during a drain or after an error stop never moves WPTR.
  if (state.draining || state.stopped) return;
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
  }
  capture_slot_done();
}

// Records complete in ring order advance WPTR and are compared with the
// admitted records in their order.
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

    const std::string where = "capture record at ring offset " + hex(offset) + " (" +
                              words_text(slot.words) + ")";
    if (state.expected.empty()) {
      errors_.push_back(where + " was never admitted");
      continue;
    }
    const CaptureRecord record = state.expected.front();
    state.expected.pop_front();
    ++state.totals.checked;
    if (!record_matches(record, slot.words)) {
      errors_.push_back(where + " differs from the next admitted record " +
                        words_text(record.words));
    }
  }
}

// =============================================================================
// Registers
// =============================================================================

// Returns false when the write is refused. The drain and the lock are
// judged in C + 1, and CTRL took effect there.
bool Model::capture_write(uint32_t address, uint32_t data, RegResult* result) {
  CaptureState& state = capture_;
  const uint32_t offset = address & 0xff;
  auto refuse = [&](unsigned code) {
    result->resp = RespSlverr;
    log_event(SrcHostReg, code, address, time_at(cycle_ - LReg), time_);
    return false;
  };

  const CaptureView& view = capture_view(cycle_ - LReg + 1);
  if (offset != RegCapCmd && view.draining) return refuse(ErrSoftReset);
  const bool ring_setting = offset == RegCapBaseLo || offset == RegCapBaseHi ||
                            offset == RegCapSize;
  const bool ctrl_locked = offset == RegCapCtrl && view.enabled;
  if ((ring_setting || ctrl_locked) && !view.idle) return refuse(ErrRegLocked);

  switch (offset) {
    case RegCapCtrl:
      return true;
    case RegCapCmd:
      if (data & 1) {
        if (!state.bursts.empty()) cover("capture_reset_in_flight");
        if (!state.draining) state.drain_from = cycle_;
        state.draining = true;
        state.order_known = false;
      }
      if ((data & 2) && state.stopped) {
        state.stopped = false;
        if (!state.error_draining && !state.draining) {
          state.admit_offset = state.wptr;
          state.next_offset = state.wptr;
          state.order_known = true;
        }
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
      state.admit_size_log2 = size_log2;

      // Offsets count modulo the new size from here on.
      const uint32_t mask = static_cast<uint32_t>((uint64_t{1} << size_log2) - 1);
      state.wptr &= mask;
      state.admit_offset &= mask;
      state.next_offset &= mask;
      return true;
    }
    case RegCapRptr:
      state.rptr = data;
      state.rptr_writes.emplace_back(cycle_, data);
      return true;
    case RegCapThreshold:
      state.threshold = data;
      return true;
    case RegCapDrops:
      return true;
    default:
      return true;
  }
}

uint32_t Model::capture_read(uint32_t address, RegResult* result) {
  (void)result;
  const CaptureState& state = capture_;
  switch (address & 0xff) {
    case RegCapCtrl:
      return state.ctrl;
    case RegCapStatus: {
      uint32_t value = state.overflow_seen ? CapStatusOverflow : 0;
      if (capture_view(cycle_).idle) value |= CapStatusIdle;
      if (state.stopped) value |= CapStatusStopped;
      return value;
    }
    case RegCapBaseLo:
      return static_cast<uint32_t>(state.base);
    case RegCapBaseHi:
      return static_cast<uint32_t>(state.base >> 32);
    case RegCapSize:
      return state.size_log2;
    case RegCapWptr:
      return state.wptr;
    case RegCapRptr:
      return state.rptr;
    case RegCapThreshold:
      return state.threshold;
    case RegCapDrops:
      return state.drops;
    default:
      return 0;
  }
}

// Interrupt causes 3 to 5. RPTR and THRESHOLD reach their registers in
// C + 2, one cycle before the model applies them.
void Model::capture_causes() {
  CaptureState& state = capture_;
  for (const PendingWrite& write : pending_writes_) {
    if (write.effect_cycle != cycle_ + 1 || !write.judged || write.refusal != ErrNone) continue;
    if ((write.address & 0xff00) != RegCapBase || capture_view(cycle_ - 1).draining) continue;
    if (write.address == RegCapBase + RegCapRptr) state.cause_rptr = write.data;
    if (write.address == RegCapBase + RegCapThreshold) state.cause_threshold = write.data;
  }

  // threshold, from the held bytes of t - 2 and THRESHOLD of t - 1
  const uint32_t mask = static_cast<uint32_t>((uint64_t{1} << state.size_log2) - 1);
  state.held_history.emplace_back(cycle_, (state.wptr - state.cause_rptr) & mask);
  while (state.held_history.size() > 3) state.held_history.pop_front();
  const auto& oldest = state.held_history.front();
  const bool reached = oldest.first + 2 == cycle_ && state.threshold_before != 0 &&
                       oldest.second >= state.threshold_before;
  state.threshold_before = state.cause_threshold;
  irq_status_ = (irq_status_ & ~(1u << 3)) | (reached ? 1u << 3 : 0);

  // An IRQ_STATUS write reaches the error log in C + 1 and clears causes 4
  // and 5 from C + 2, where a cause set in that cycle stays set.
  for (const PendingWrite& write : pending_writes_) {
    if (write.effect_cycle == cycle_ + 1 && write.address == RegErrlogBase + RegIrqStatus) {
      irq_status_ &= ~(write.data & 0x30u);
    }
  }

  // overflow in t + 3 of a drop in t, error in e + 2 of the response in e
  while (!state.overflow_cause_due.empty() && state.overflow_cause_due.front() <= cycle_) {
    irq_status_ |= 1u << 4;
    state.overflow_cause_due.pop_front();
  }
  while (!state.error_cause_due.empty() && state.error_cause_due.front() <= cycle_) {
    irq_status_ |= 1u << 5;
    state.error_cause_due.pop_front();
  }
}

}  // namespace kq
