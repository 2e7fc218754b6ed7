// =============================================================================
// kq_model_readout.cpp : readout inputs, outcome register and feedback
// =============================================================================

#include <algorithm>

#include "kq_dsp.h"
#include "kq_model.h"

namespace kq {

namespace {

constexpr int64_t Sum48Max = (int64_t{1} << 47) - 1;
constexpr int64_t Sum48Min = -(int64_t{1} << 47);
constexpr uint32_t ShiftMask = 0x00001f1f;
constexpr uint32_t ChargeMask = 0xffff010f;
constexpr uint32_t RuleMask = 0xffff007f;
constexpr unsigned MaxInputShift = 16;
constexpr unsigned MaxFilterLength = 8;

// rnd(x, n) with rnd(x, 0) = x
int64_t round_shift(int64_t value, unsigned shift) {
  return shift == 0 ? value : rnd(value, static_cast<int>(shift));
}

bool full_scale(int16_t sample) { return sample == -32768 || sample == 32767; }

}  // namespace

// =============================================================================
// State
// =============================================================================

void Model::readout_reset_state() {
  for (Input& input : inputs_) input = Input();
  for (OutcomeBit& bit : bits_) bit = OutcomeBit();
  for (uint32_t& view : view_before_) view = 0;
  default_bits_ = 0;
  default_before_ = 0;
  stale_count_ = 0;
  rejected_count_ = 0;
  results_in_flight_.clear();
  ro_clears_.clear();
  for (auto& steps : rule_steps_) {
    for (uint32_t& step : steps) step = 0;
  }
  rdo_entries_.clear();
  for (auto& spans : busy_spans_) spans.clear();
}

void Model::adc_input(int input, int16_t lane0, int16_t lane1, bool oor) {
  Input& state = inputs_[input];
  state.adc[0] = lane0;
  state.adc[1] = lane1;
  state.oor = oor;
}

std::vector<ShotRecord> Model::take_shots() {
  std::vector<ShotRecord> shots;
  shots.swap(shots_);
  return shots;
}

void Model::post_result(int input, unsigned bit, uint64_t tag, uint64_t write_cycle, bool value,
                        bool invalid, bool unknown, bool sums_known, int64_t sum_i,
                        int64_t sum_q) {
  results_in_flight_.push_back({write_cycle, write_cycle + LDeliver, bit, tag, value && !invalid,
                                invalid, unknown, sums_known, sum_i, sum_q, input, false, false});
}

uint32_t Model::unknown_bits() const {
  uint32_t mask = 0;
  for (int bit = 0; bit < NumResultBits; ++bit) mask |= uint32_t{bits_[bit].unknown} << bit;
  return mask;
}

// =============================================================================
// Start of a cycle
// =============================================================================

// A window whose RDO starts in the clear cycle opens on the cleared phase, so
// it is left valid and nothing is logged.
void Model::readout_clear() {
  for (auto clear = ro_clears_.begin(); clear != ro_clears_.end();) {
    if (clear->first != cycle_) {
      ++clear;
      continue;
    }
    for (int input = 0; input < NumInputs; ++input) {
      if (!((clear->second >> input) & 1)) continue;
      Input& state = inputs_[input];
      state.racc = 0;
      if (state.window.active && state.window.start != cycle_) {
        state.window.invalid = true;
        log_event(SrcRo0 + static_cast<unsigned>(input), ErrRoClearInWindow,
                  static_cast<unsigned>(input));
      }
    }
    clear = ro_clears_.erase(clear);
  }
}

// A stale result was counted and logged at its write and is dropped here.
void Model::deliver_results() {
  stats_.begin();
  for (auto result = results_in_flight_.begin(); result != results_in_flight_.end();) {
    if (result->deliver_cycle != cycle_) {
      ++result;
      continue;
    }
    OutcomeBit& bit = bits_[result->bit];
    if (bit.tag != result->tag && !result->stale) {
      errors_.push_back("a result for bit " + std::to_string(result->bit) +
                        " lost its bit after the write cycle");
    }
    if (!result->stale && bit.tag == result->tag) {
      bit.valid = true;
      bit.value = result->value;
      bit.invalid = result->invalid;
      bit.pending = false;
      bit.unknown = result->unknown;
      bit.deliver_cycle = cycle_;
      stats_.deliver({result->bit, result->value, result->invalid,
                      result->sums_known && !result->unknown, !result->unknown, result->sum_i,
                      result->sum_q});
      if (result->unknown) {
        for (int channel = 0; channel < NumChannels; ++channel) {
          for (const uint32_t rule : channels_[channel].rules) {
            if ((rule & 1) && ((rule >> 2) & 0x1f) == result->bit) {
              errors_.push_back("a feedback rule follows bit " + std::to_string(result->bit) +
                                ", whose result used weights that hold no known value");
            }
          }
        }
      } else if (!result->invalid) {
        for (int channel = 0; channel < NumChannels; ++channel) {
          for (int frame = 0; frame < NumFrames; ++frame) {
            const uint32_t rule = channels_[channel].rules[frame];
            const bool enabled = rule & 1;
            const bool polarity = (rule >> 1) & 1;
            const unsigned rule_bit = (rule >> 2) & 0x1f;
            if (enabled && rule_bit == result->bit && polarity == result->value) {
              ++counts_.rule_steps;
              rule_steps_[channel][frame] += (rule >> 16) << 16;
            }
          }
        }
      }
    }
    result = results_in_flight_.erase(result);
  }

  uint32_t views[4];
  uint32_t status[NumInputs];
  readout_views(views, status);
  stats_.settle(views[3], views[1], views[2], unknown_bits());
}

void Model::decide(int channel) {
  Channel& state = channels_[channel];
  if (!state.deferred) return;
  state.deferred = false;
  const uint64_t word = state.deferred_word;
  const unsigned cond = static_cast<unsigned>(field(word, 56, 55));
  const unsigned bit = static_cast<unsigned>(field(word, 54, 50));
  const OutcomeBit& view = bits_[bit];

  if (view.unknown && !view.pending) {
    errors_.push_back("channel " + std::to_string(channel) + " decides on bit " +
                      std::to_string(bit) + ", whose result used weights that hold no known value");
  }
  const bool usable = view.valid && !view.pending && !view.invalid;
  bool value = (default_before_ >> bit) & 1;

  // results delivered at the start cycle and one cycle after it
  if (usable && view.deliver_cycle == cycle_) cover("cond_result_at_deadline");
  if (view.pending) {
    for (const Result& result : results_in_flight_) {
      if (result.bit == bit && result.tag == view.tag && result.deliver_cycle == cycle_ + 1) {
        cover("cond_result_one_late");
      }
    }
  }

  if (usable) {
    ++counts_.decisions_on_result;
    value = view.value;
  } else {
    ++counts_.decisions_on_default;
    const bool invalid = view.invalid && !view.pending;
    log_event(static_cast<unsigned>(channel), invalid ? ErrCondInvalid : ErrCondLate,
              bit | (state.deferred_addr << 5));
    violation_set_[channel] |= invalid ? 2u : 1u;
  }
  if (trace_) {
    notes_.push_back("ch" + std::to_string(channel) + " decides on bit " + std::to_string(bit) +
                     (usable ? " (result) " : " (default) ") + std::to_string(value ? 1 : 0));
  }
  const bool taken = value == (cond == 1);
  cover_issue(word, cond == 1 ? (taken ? "if_set_taken" : "if_set_skipped")
                              : (taken ? "if_clear_taken" : "if_clear_skipped"));
  if (taken) execute_pulse(channel, word);
}

void Model::apply_rules() {
  for (int channel = 0; channel < NumChannels; ++channel) {
    for (int frame = 0; frame < NumFrames; ++frame) {
      channels_[channel].frames[frame].off += rule_steps_[channel][frame];
      rule_steps_[channel][frame] = 0;
    }
  }
}

// =============================================================================
// End of a cycle, samples taken at the rising edge
// =============================================================================

void Model::readout_sample(Input& state, Window& window, int lane, int16_t sample) {
  const int input = static_cast<int>(&state - inputs_.data());
  const uint64_t index = window.samples++;
  if (full_scale(sample)) {
    window.invalid = true;
    cover("ro_full_scale_in_window");
  }

  if (!window.charge) {
    const SinCos value = sincos(state.racc + static_cast<uint32_t>(lane) * state.nco_freq);
    const uint64_t base = window.set.weight & (WeightDepth - 1);
    const uint64_t entry = std::min<uint64_t>(base + index, WeightDepth - 1);
    const int64_t weight = weights_[input][entry];
    const uint32_t address = MemWeightBase + MemWeightSpan * static_cast<uint32_t>(input) +
                             2 * static_cast<uint32_t>(entry);
    const unsigned bytes = 3u << (address & 7);
    if ((known_[address >> 3] & bytes) != bytes) window.unknown = true;
    const int64_t ref_i = rnd(weight * value.cos, 16);
    const int64_t ref_q = rnd(weight * -int64_t{value.sin}, 16);
    const unsigned shift = window.set.shift & 0x1f;
    const int64_t product_i = round_shift(sample * ref_i, shift);
    const int64_t product_q = round_shift(sample * ref_q, shift);
    const int64_t sum_i = window.sum_i + product_i;
    const int64_t sum_q = window.sum_q + product_q;
    window.sum_i = std::clamp(sum_i, Sum48Min, Sum48Max);
    window.sum_q = std::clamp(sum_q, Sum48Min, Sum48Max);
    if (window.sum_i != sum_i || window.sum_q != sum_q) window.invalid = true;
    return;
  }

  const unsigned length_log = window.set.charge & 0xf;
  const size_t length = size_t{1} << length_log;
  window.recent.push_back(sample);
  window.moving += sample;
  if (window.recent.size() > length) {
    window.moving -= window.recent.front();
    window.recent.pop_front();
  }
  if (index + 1 < length) return;
  const int64_t filtered = window.moving >> length_log;
  const int64_t threshold = static_cast<int32_t>(window.set.threshold);
  const bool polarity = (window.set.charge >> 8) & 1;
  if (index + 1 == length || (polarity ? filtered < window.peak : filtered > window.peak)) {
    window.peak = filtered;
  }
  const bool past = polarity ? filtered < threshold : filtered > threshold;
  window.run = past ? window.run + 1 : 0;
  const uint32_t dwell = std::max<uint32_t>(1, window.set.charge >> 16);
  if (window.run >= dwell) window.blip = true;
}

void Model::readout_finish(int input) {
  Input& state = inputs_[input];
  Window& window = state.window;
  bool invalid = window.invalid;
  bool value = false;
  int64_t decision = window.peak;

  if (!window.charge) {
    const int64_t cosine = sign_extend(window.set.rotation & 0xffff, 16);
    const int64_t sine = sign_extend(window.set.rotation >> 16, 16);
    const __int128 rotated = static_cast<__int128>(window.sum_i) * cosine -
                             static_cast<__int128>(window.sum_q) * sine;
    const int shift = 15 + static_cast<int>((window.set.shift >> 8) & 0x1f);
    const __int128 scaled = rotated >> shift;
    if (scaled < INT32_MIN || scaled > INT32_MAX) invalid = true;
    value = scaled >= static_cast<int32_t>(window.set.threshold);
    decision = static_cast<int64_t>(std::clamp<__int128>(scaled, INT64_MIN, INT64_MAX));
  } else {
    const uint64_t length = uint64_t{1} << (window.set.charge & 0xf);
    if (window.samples < length) invalid = true;
    value = window.blip;
  }
  if (invalid) value = false;

  cover(window.charge ? "ro_window_charge" : "ro_window_reflect");
  post_result(input, window.bit, window.tag, cycle_ + LResult - LDeliver, value, invalid,
              window.unknown, true, window.sum_i, window.sum_q);
  capture_result(input, window, cycle_ + LResult - LDeliver, value, invalid);
  shots_.push_back({input, window.bit, cycle_, cycle_ + LResult, value, invalid, false, false,
                    window.sum_i, window.sum_q, decision});
  window.active = false;
}

// The ADC samples of one cycle into an open window
void Model::readout_take(int input, Window& window) {
  Input& state = inputs_[input];
  if (state.oor) {
    window.invalid = true;
    cover("ro_oor_in_window");
  }
  for (int lane = 0; lane < AdcLanes; ++lane) readout_sample(state, window, lane, state.adc[lane]);
}

// A window ended by a cut or readout reset in E has taken the samples up to
// E. Its result is invalid with value 0 and the partial sums.
void Model::readout_finish_ended(int input) {
  Window& window = inputs_[input].ending;
  const uint64_t write_cycle = cycle_ + LResult - LDeliver;
  post_result(input, window.bit, window.tag, write_cycle, false, true);
  capture_result(input, window, write_cycle, false, true);
  shots_.push_back({input, window.bit, cycle_, cycle_ + LResult, false, true, false, true,
                    window.sum_i, window.sum_q, 0});
  window.active = false;
}

void Model::readout_end() {
  for (int input = 0; input < NumInputs; ++input) {
    Input& state = inputs_[input];
    Window& window = state.window;
    if (window.active && cycle_ >= window.open && cycle_ <= window.last) {
      readout_take(input, window);
      capture_raw_cycle(input, window, cycle_ == window.last);
      if (cycle_ == window.last) readout_finish(input);
    }
    Window& ending = state.ending;
    if (ending.active && cycle_ == ending.end_at) {
      const bool open = cycle_ >= ending.open && cycle_ <= ending.last;
      if (open) {
        readout_take(input, ending);
        capture_raw_cycle(input, ending, true);
      }
      readout_finish_ended(input);
    }
    state.racc += 2 * state.nco_freq;
  }
}

// =============================================================================
// Registers
// =============================================================================

// The input registers are judged right after the arbitration of C + 1, so
// an RDO that starts in C + 2 is the first to see MODE and RO_DELAY.
void Model::judge_readout_writes() {
  for (PendingWrite& write : pending_writes_) {
    if (write.judged || write.effect_cycle != cycle_ + LReg - 1 ||
        write.address < RegReadoutBase ||
        write.address >= RegReadoutBase + NumInputs * RegReadoutSpan ||
        !readout_mapped(write.address)) {
      continue;
    }
    judge_write(write);

    const int input = static_cast<int>((write.address - RegReadoutBase) / RegReadoutSpan);
    if (write.refusal == ErrRegLocked && (write.address & 0xff) == RegRoMode &&
        !inputs_[input].window.active && !rdo_starting(input)) {
      cover("ro_mode_locked_before_start");
    }
  }
}

// An RDO of the input, accepted by the arbitration, that starts in this cycle
bool Model::rdo_starting(int input) const {
  for (const RdoEntry& entry : rdo_entries_) {
    if (static_cast<int>(entry.input) == input && entry.arbitrated && entry.owner &&
        entry.code == ErrNone && entry.start == cycle_) {
      return true;
    }
  }
  return false;
}

void Model::readout_setting(Input& state, uint32_t offset, uint32_t data) {
  switch (offset) {
    case RegRoMode:
      state.mode = data & 1;
      state.update = (data >> 1) & 1;
      return;
    case RegRoDelay:
      state.ro_delay = data & 0xffff;
      return;
    case RegRoNcoFreq:
      state.nco_freq = data;
      return;
    default:
      break;
  }
  DiscSet& set = state.sets[(offset - RegRoSetBase) / RegRoSetSpan];
  switch ((offset - RegRoSetBase) % RegRoSetSpan) {
    case RegRoRotation:
      set.rotation = data;
      break;
    case RegRoThreshold:
      set.threshold = data;
      break;
    case RegRoShift:
      set.shift = data & ShiftMask;
      break;
    case RegRoWeight:
      set.weight = data & (WeightDepth - 1);
      break;
    default:
      set.charge = data & ChargeMask;
      break;
  }
}

bool Model::readout_mapped(uint32_t address) const {
  const uint32_t offset = address & 0xff;
  if (address >= RegReadoutBase && address < RegReadoutBase + NumInputs * RegReadoutSpan) {
    if (offset <= RegRoCmd) return true;
    if (offset < RegRoSetBase || offset >= RegRoSetBase + NumDiscSets * RegRoSetSpan) return false;
    return ((offset - RegRoSetBase) % RegRoSetSpan) <= RegRoCharge;
  }
  if ((address & 0xff00) == RegMeasBase) return offset <= RegMeasRejected;
  if (address >= RegChannelBase && address < RegChannelBase + NumChannels * RegChannelSpan) {
    return offset >= RegChRule && offset < RegChRule + 4 * NumFrames;
  }
  return false;
}

// Locks and values, judged in the cycle the write reaches its register
unsigned Model::readout_refusal(uint32_t address, uint32_t data) const {
  const uint32_t offset = address & 0xff;
  if (address >= RegChannelBase && address < RegChannelBase + NumChannels * RegChannelSpan) {
    return ErrNone;
  }
  if ((address & 0xff00) == RegMeasBase) return ErrNone;
  const int input = static_cast<int>((address - RegReadoutBase) / RegReadoutSpan);
  const Input& state = inputs_[input];
  if (offset == RegRoStatus || offset == RegRoCmd) return ErrNone;

  // settings, locked while a window is scheduled or open, and MODE from the
  // arbitration of an accepted RDO. The judgement runs before the RDOs of the
  // cycle start, so a window that starts here counts separately.
  if (state.window.active || rdo_starting(input)) return ErrRegLocked;
  if (offset == RegRoMode && cycle_ < state.mode_free_from) return ErrRegLocked;
  if (offset == RegRoDelay) {
    return (data & 0xffff) < static_cast<uint32_t>(MinRoDelay) ? ErrRegValue : ErrNone;
  }
  if (offset < RegRoSetBase) return ErrNone;
  switch ((offset - RegRoSetBase) % RegRoSetSpan) {
    case RegRoRotation:
    case RegRoThreshold:
    case RegRoWeight:
      return ErrNone;
    case RegRoShift:
      return (data & 0x1f) > MaxInputShift ? ErrRegValue : ErrNone;
    default:
      return (data & 0xf) > MaxFilterLength ? ErrRegValue : ErrNone;
  }
}

void Model::readout_write(uint32_t address, uint32_t data) {
  const uint32_t offset = address & 0xff;
  if (address >= RegChannelBase && address < RegChannelBase + NumChannels * RegChannelSpan) {
    const int channel = static_cast<int>((address - RegChannelBase) / RegChannelSpan);
    channels_[channel].rules[(offset - RegChRule) / 4] = data & RuleMask;
    return;
  }

  if ((address & 0xff00) == RegMeasBase) {
    if (offset == RegMeasDefault) default_bits_ = data;
    if (offset == RegMeasStale) stale_count_ = 0;
    if (offset == RegMeasRejected) rejected_count_ = 0;
    return;
  }

  const int input = static_cast<int>((address - RegReadoutBase) / RegReadoutSpan);
  switch (offset) {
    case RegRoCmd:
      if (data & 1) readout_reset(input);
      return;
    case RegRoStatus:
    case RegRoMode:
    case RegRoDelay:
      return;
    default:
      readout_setting(inputs_[input], offset, data);
      return;
  }
}

void Model::readout_views(uint32_t views[4], uint32_t status[NumInputs]) const {
  for (int index = 0; index < 4; ++index) views[index] = 0;
  for (int bit = 0; bit < NumResultBits; ++bit) {
    views[0] |= uint32_t{bits_[bit].valid} << bit;
    views[1] |= uint32_t{bits_[bit].value} << bit;
    views[2] |= uint32_t{bits_[bit].invalid} << bit;
    views[3] |= uint32_t{bits_[bit].pending} << bit;
  }
  for (int input = 0; input < NumInputs; ++input) {
    const Input& state = inputs_[input];
    status[input] = (state.window.active ? 1u : 0u) | (state.update ? 2u : 0u) |
                    (cycle_ < state.reset_end ? 4u : 0u);
  }
}

uint32_t Model::readout_read(uint32_t address, RegResult* result) {
  const uint32_t offset = address & 0xff;
  if (address >= RegChannelBase && address < RegChannelBase + NumChannels * RegChannelSpan) {
    const int channel = static_cast<int>((address - RegChannelBase) / RegChannelSpan);
    return channels_[channel].rules[(offset - RegChRule) / 4];
  }

  uint32_t views[4];
  uint32_t status[NumInputs];
  readout_views(views, status);
  if ((address & 0xff00) == RegMeasBase) {
    switch (offset) {
      case RegMeasDefault:
        return default_bits_;
      case RegMeasStale:
        return stale_count_;
      case RegMeasRejected:
        return rejected_count_;
      default: {
        // A view may show the cycle before the read's sample cycle, and a
        // result from unknown weights has no known value or invalid flag.
        const int index = static_cast<int>((offset - RegMeasValid) / 4);
        if (offset == RegMeasValue || offset == RegMeasInvalid) result->care &= ~unknown_bits();
        result->alt_valid = true;
        result->alt_data = view_before_[index];
        return views[index];
      }
    }
  }

  const int input = static_cast<int>((address - RegReadoutBase) / RegReadoutSpan);
  const Input& state = inputs_[input];
  switch (offset) {
    case RegRoMode:
      return state.mode | (state.update ? 2u : 0u);
    case RegRoDelay:
      return state.ro_delay;
    case RegRoNcoFreq:
      return state.nco_freq;
    case RegRoStatus:
      // Busy during a readout reset is not defined, and a change may show a
      // cycle late.
      if (cycle_ < state.reset_end) result->care &= ~1u;
      result->alt_valid = true;
      result->alt_data = ro_status_before_[input];
      return status[input];
    case RegRoCmd:
      return 0;
    default:
      break;
  }
  const DiscSet& set = state.sets[(offset - RegRoSetBase) / RegRoSetSpan];
  switch ((offset - RegRoSetBase) % RegRoSetSpan) {
    case RegRoRotation:
      return set.rotation;
    case RegRoThreshold:
      return set.threshold;
    case RegRoShift:
      return set.shift;
    case RegRoWeight:
      return set.weight;
    default:
      return set.charge;
  }
}

}  // namespace kq
