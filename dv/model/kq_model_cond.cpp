// =============================================================================
// kq_model_cond.cpp : matrix, FIR, IIR and saturation of every channel
// =============================================================================

#include "kq_model_cond.h"

#include <algorithm>
#include <set>

#include "kq_dsp.h"

namespace kq {

namespace {

constexpr size_t OutputRing = 4096;
constexpr size_t MaxReadings = 256;
constexpr int Unassigned = 99;
constexpr uint64_t VersionKeep = 64;

constexpr uint32_t DecayMask = 0x3fffff;
constexpr uint32_t GainMask = 0x3fffffff;
constexpr int GainBits = 30;
constexpr int64_t Sat20 = (int64_t{1} << 19) - 1;
constexpr int64_t Sat56 = (int64_t{1} << 55) - 1;
constexpr int StateFraction = 32;
constexpr int MultiplicandShift = 27;

// Cycle, counted from the start cycle S of a sample, in which each group's
// coefficient feeds the register of its stage (stages 10, 11, 12, 15, 16).
constexpr int UseCycle[NumCoefGroups] = {9, 10, 11, 14, 15};
const char* const GroupNames[NumCoefGroups] = {"matrix", "offsets", "FIR", "IIR B", "IIR D"};

// The specification fixes the register write to cycle C + L_REG but not the
// pipeline point at which a coefficient change meets a running pulse, so
// these shifts from the nominal cycle stay open until the DUT shows one.
const std::vector<int> CandidateShifts = {-1, 0, 1, 2};

int index_of(uint32_t offset) { return static_cast<int>((offset - RegChIirD1) / 4); }

uint32_t word_mask(uint32_t offset) {
  if (offset >= RegChQmcI) return 0xffffffff;
  return (offset - RegChIirD1) % 0x20 < 0x10 ? DecayMask : GainMask;
}

CoefGroup group_of(uint32_t offset) {
  if (offset == RegChQmcI || offset == RegChQmcQ) return GroupMatrix;
  if (offset == RegChOffset) return GroupOffset;
  if (offset >= RegChFirI) return GroupFir;
  const uint32_t within = (offset - RegChIirD1) % 0x20;
  return within < 0x10 ? GroupIirD : GroupIirB;
}

int64_t half(uint32_t word, int which) {
  return sign_extend(which == 0 ? word & 0xffff : word >> 16, 16);
}

}  // namespace

// =============================================================================
// Registers
// =============================================================================

CondChain::CondChain() {
  Reading first;
  first.shift.fill(Unassigned);
  readings_.push_back(first);
  for (auto& open : open_) open = CandidateShifts;
  reset(0);
}

bool CondChain::mapped(uint32_t offset) {
  return offset >= RegChIirD1 && offset < RegChCoefEnd && offset != RegChOffset + 4;
}

CondChain::Coefs CondChain::identity_coefs() {
  Coefs identity;
  identity.words[index_of(RegChQmcI)] = 0x00004000;
  identity.words[index_of(RegChQmcQ)] = 0x40000000;
  identity.words[index_of(RegChFirI)] = 0x00004000;
  identity.words[index_of(RegChFirQ)] = 0x00004000;
  return identity;
}

bool CondChain::identity(int channel) const {
  return versions_[channel].back().coefs.words == identity_coefs().words;
}

void CondChain::reset(uint64_t cycle) {
  const Coefs identity = identity_coefs();
  for (auto& versions : versions_) {
    versions.clear();
    versions.push_back({cycle, identity});
  }
  for (Reading& reading : readings_) {
    for (ChannelState& state : reading.channels) {
      state = ChannelState();
      state.out_i.assign(OutputRing, 0);
      state.out_q.assign(OutputRing, 0);
    }
  }
}

void CondChain::write(int channel, uint32_t offset, uint32_t data, uint64_t cycle, unsigned mode,
                      const std::function<bool(uint64_t, uint64_t)>& live) {
  std::deque<Version>& versions = versions_[channel];
  Coefs coefs = versions.back().coefs;
  const uint32_t old_word = coefs.words[index_of(offset)];
  const uint32_t new_word = data & word_mask(offset);
  coefs.words[index_of(offset)] = new_word;
  if (versions.back().cycle == cycle) {
    versions.back().coefs = coefs;
  } else {
    versions.push_back({cycle, coefs});
  }
  prune_versions(channel, cycle);

  // A change matters to the timing readings only where the mode uses it.
  const CoefGroup group = group_of(offset);
  const uint32_t changed = old_word ^ new_word;
  const bool rf = mode == 0;
  bool relevant = changed != 0;
  if (group == GroupMatrix || offset >= RegChFirQ) relevant &= rf;
  if (group == GroupIirD || group == GroupIirB) relevant &= !rf;
  if (offset == RegChOffset && !rf) relevant &= (changed & 0xffff) != 0;
  if (!relevant) return;

  // Start cycles whose coefficient depends on the reading
  const std::vector<int>& open = open_[group];
  bool unassigned = false;
  for (const Reading& reading : readings_) unassigned |= reading.shift[group] == Unassigned;
  if (!unassigned) return;
  const int low = *std::min_element(open.begin(), open.end());
  const int high = *std::max_element(open.begin(), open.end());
  const int64_t first = static_cast<int64_t>(cycle) - UseCycle[group] - high;
  const int64_t last = static_cast<int64_t>(cycle) - UseCycle[group] - low - 1;
  if (open.size() > 1 && last >= 0 &&
      !live(static_cast<uint64_t>(std::max<int64_t>(first, 0)), static_cast<uint64_t>(last))) {
    return;
  }

  // fork
  std::vector<Reading> forked;
  for (const Reading& reading : readings_) {
    if (reading.shift[group] != Unassigned) {
      forked.push_back(reading);
      continue;
    }
    for (int shift : open) {
      forked.push_back(reading);
      forked.back().shift[group] = shift;
    }
  }
  if (forked.size() > MaxReadings) {
    errors_.push_back("coefficient changes during pulses left more than " +
                      std::to_string(MaxReadings) + " readings of the pipeline timing open");
    return;
  }
  readings_.swap(forked);
}

uint32_t CondChain::read(int channel, uint32_t offset) const {
  return versions_[channel].back().coefs.words[index_of(offset)];
}

const CondChain::Coefs& CondChain::coefs_at(int channel, uint64_t cycle) const {
  const std::deque<Version>& versions = versions_[channel];
  for (auto version = versions.rbegin(); version != versions.rend(); ++version) {
    if (version->cycle <= cycle) return version->coefs;
  }
  return versions.front().coefs;
}

void CondChain::prune_versions(int channel, uint64_t cycle) {
  std::deque<Version>& versions = versions_[channel];
  while (versions.size() > 1 && versions[1].cycle + VersionKeep < cycle) versions.pop_front();
}

// =============================================================================
// Datapath
// =============================================================================

void CondChain::process(int channel, uint64_t sample_cycle, const ChainInput input[Lanes],
                        unsigned mode) {
  const bool rf = mode == 0;
  const bool masked = input[0].masked;

  for (Reading& reading : readings_) {
    auto at = [&](CoefGroup group) -> const Coefs& {
      const int shift = reading.shift[group] == Unassigned ? 0 : reading.shift[group];
      return coefs_at(channel, sample_cycle + UseCycle[group] + shift);
    };
    auto word = [](const Coefs& coefs, uint32_t offset) { return coefs.words[index_of(offset)]; };
    ChannelState& state = reading.channels[channel];

    // quadrature correction and offsets (x1)
    const Coefs& matrix = at(GroupMatrix);
    const Coefs& offsets = at(GroupOffset);
    const int64_t m11 = half(word(matrix, RegChQmcI), 0);
    const int64_t m12 = half(word(matrix, RegChQmcI), 1);
    const int64_t m21 = half(word(matrix, RegChQmcQ), 0);
    const int64_t m22 = half(word(matrix, RegChQmcQ), 1);
    const int64_t offset_i = half(word(offsets, RegChOffset), 0);
    const int64_t offset_q = half(word(offsets, RegChOffset), 1);
    int64_t x1[2][Lanes];
    for (int lane = 0; lane < Lanes; ++lane) {
      const int64_t i = input[lane].i;
      const int64_t q = input[lane].q;
      if (masked) {
        x1[0][lane] = 0;
        x1[1][lane] = 0;
      } else if (rf) {
        x1[0][lane] = rnd(m11 * i + m12 * q, 14) + offset_i;
        x1[1][lane] = rnd(m21 * i + m22 * q, 14) + offset_q;
      } else {
        x1[0][lane] = i + offset_i;
        x1[1][lane] = 0;
      }
    }

    // FIR (x2)
    const Coefs& fir = at(GroupFir);
    int64_t x2[2][Lanes];
    for (int path = 0; path < 2; ++path) {
      const uint32_t base = path == 0 ? RegChFirI : RegChFirQ;
      std::array<int64_t, FirTaps>& history = state.history[path];
      for (int lane = 0; lane < Lanes; ++lane) {
        std::copy_backward(history.begin(), history.end() - 1, history.end());
        history[0] = x1[path][lane];
        int64_t sum = 0;
        for (int tap = 0; tap < FirTaps; ++tap) {
          sum += half(word(fir, base + 4 * static_cast<uint32_t>(tap / 2)), tap % 2) * history[tap];
        }
        x2[path][lane] = clamp(rnd(sum, 14), -Sat20 - 1, Sat20);
      }
    }

    // bias-tee IIR on the I lane of a DC channel (x3)
    int64_t x3[2][Lanes];
    for (int lane = 0; lane < Lanes; ++lane) {
      x3[0][lane] = x2[0][lane];
      x3[1][lane] = x2[1][lane];
    }
    if (rf || masked) {
      state.state.fill(0);
    } else {
      const Coefs& decays = at(GroupIirD);
      const Coefs& gains = at(GroupIirB);
      int64_t sections[Lanes] = {};
      for (int section = 0; section < IirSections; ++section) {
        const uint32_t d_base = section == 0 ? RegChIirD1 : RegChIirD2;
        const uint32_t b_base = section == 0 ? RegChIirB1 : RegChIirB2;
        const int64_t previous = state.state[section];
        const int64_t multiplicand = 2 * (previous >> MultiplicandShift) + 1;
        int64_t value = 0;
        for (int p = 0; p < IirCoefs; ++p) {
          const int64_t d = word(decays, d_base + 4 * static_cast<uint32_t>(p));
          int64_t sum = previous - d * multiplicand;
          for (int m = 0; m <= p; ++m) {
            const int64_t b =
                sign_extend(word(gains, b_base + 4 * static_cast<uint32_t>(p - m)), GainBits);
            sum += b * x2[0][m];
          }
          value = clamp(sum, -Sat56 - 1, Sat56);
          sections[p] += value;
        }
        state.state[section] = value;
      }
      for (int p = 0; p < IirCoefs; ++p) x3[0][p] += rnd(sections[p], StateFraction);
    }

    // saturation, clip counts and mask
    for (int lane = 0; lane < Lanes; ++lane) {
      const int32_t i = sat16(x3[0][lane]);
      const int32_t q = sat16(x3[1][lane]);
      if (!masked && i != x3[0][lane]) ++state.clip_i;
      if (!masked && q != x3[1][lane]) ++state.clip_q;
      const size_t slot = (4 * sample_cycle + static_cast<uint64_t>(lane)) % OutputRing;
      state.out_i[slot] = static_cast<int16_t>(masked ? 0 : i);
      state.out_q[slot] = static_cast<int16_t>(masked ? 0 : q);
    }
  }
}

void CondChain::output(size_t reading, int channel, uint64_t sample, int32_t* i,
                       int32_t* q) const {
  const ChannelState& state = readings_[reading].channels[channel];
  *i = state.out_i[sample % OutputRing];
  *q = state.out_q[sample % OutputRing];
}

// Each reading counts its own clips, which are handed over once every
// reading agrees on them.
void CondChain::take_clips(int channel, uint32_t* clip_i, uint32_t* clip_q) {
  *clip_i = 0;
  *clip_q = 0;
  const ChannelState& first = readings_[0].channels[channel];
  for (const Reading& reading : readings_) {
    const ChannelState& state = reading.channels[channel];
    if (state.clip_i != first.clip_i || state.clip_q != first.clip_q) return;
  }
  *clip_i = first.clip_i;
  *clip_q = first.clip_q;
  for (Reading& reading : readings_) {
    reading.channels[channel].clip_i = 0;
    reading.channels[channel].clip_q = 0;
  }
}

// =============================================================================
// Timing readings
// =============================================================================

void CondChain::keep(const std::vector<bool>& matching) {
  std::vector<Reading> kept;
  for (size_t index = 0; index < readings_.size(); ++index) {
    if (matching[index]) kept.push_back(readings_[index]);
  }
  if (kept.empty()) return;
  readings_.swap(kept);
  for (int group = 0; group < NumCoefGroups; ++group) {
    std::set<int> shifts;
    bool assigned = true;
    for (const Reading& reading : readings_) {
      shifts.insert(reading.shift[group]);
      assigned &= reading.shift[group] != Unassigned;
    }
    if (assigned) open_[group].assign(shifts.begin(), shifts.end());
  }
}

std::string CondChain::timing() const {
  std::string text;
  for (int group = 0; group < NumCoefGroups; ++group) {
    if (!text.empty()) text += ", ";
    text += std::string(GroupNames[group]) + " in cycle S+" + std::to_string(UseCycle[group]);
    bool assigned = true;
    for (const Reading& reading : readings_) assigned &= reading.shift[group] != Unassigned;
    if (!assigned) {
      text += " (not seen)";
      continue;
    }
    text += " shifted by";
    for (size_t index = 0; index < open_[group].size(); ++index) {
      text += (index ? " or " : " ") + std::to_string(open_[group][index]);
    }
  }
  return text;
}

std::vector<std::string> CondChain::take_errors() {
  std::vector<std::string> errors;
  errors.swap(errors_);
  return errors;
}

}  // namespace kq
