// =============================================================================
// kq_model_cond.cpp : matrix, FIR, IIR and saturation of every channel
// =============================================================================

#include "kq_model_cond.h"

#include <algorithm>

#include "kq_dsp.h"

namespace kq {

namespace {

constexpr size_t OutputRing = 4096;
constexpr uint64_t VersionKeep = 64;

constexpr uint32_t DecayMask = 0x3fffff;
constexpr uint32_t GainMask = 0x3fffffff;
constexpr int GainBits = 30;
constexpr int64_t Sat20 = (int64_t{1} << 19) - 1;
constexpr int64_t Sat56 = (int64_t{1} << 55) - 1;
constexpr int StateFraction = 32;
constexpr int MultiplicandShift = 27;

// The samples of start cycle S use a value written to take effect in cycle E
// when E <= S + n.
constexpr int EffectLimit[NumCoefGroups] = {10, 10, 12, 15};
const char* const GroupNames[NumCoefGroups] = {"matrix", "offsets", "FIR", "IIR"};

int index_of(uint32_t offset) { return static_cast<int>((offset - RegChIirD1) / 4); }

uint32_t word_mask(uint32_t offset) {
  if (offset >= RegChQmcI) return 0xffffffff;
  return (offset - RegChIirD1) % 0x20 < 0x10 ? DecayMask : GainMask;
}

int64_t half(uint32_t word, int which) {
  return sign_extend(which == 0 ? word & 0xffff : word >> 16, 16);
}

}  // namespace

// =============================================================================
// Registers
// =============================================================================

CondChain::CondChain() { reset(0); }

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
  for (ChannelState& state : channels_) {
    state = ChannelState();
    state.out_i.assign(OutputRing, 0);
    state.out_q.assign(OutputRing, 0);
  }
}

void CondChain::write(int channel, uint32_t offset, uint32_t data, uint64_t cycle) {
  std::deque<Version>& versions = versions_[channel];
  Coefs coefs = versions.back().coefs;
  coefs.words[index_of(offset)] = data & word_mask(offset);
  if (versions.back().cycle == cycle) {
    versions.back().coefs = coefs;
  } else {
    versions.push_back({cycle, coefs});
  }
  prune_versions(channel, cycle);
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

  auto at = [&](CoefGroup group) -> const Coefs& {
    return coefs_at(channel, sample_cycle + EffectLimit[group]);
  };
  auto word = [](const Coefs& coefs, uint32_t offset) { return coefs.words[index_of(offset)]; };
  ChannelState& state = channels_[channel];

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
    const Coefs& iir = at(GroupIir);
    int64_t sections[Lanes] = {};
    for (int section = 0; section < IirSections; ++section) {
      const uint32_t d_base = section == 0 ? RegChIirD1 : RegChIirD2;
      const uint32_t b_base = section == 0 ? RegChIirB1 : RegChIirB2;
      const int64_t previous = state.state[section];
      const int64_t multiplicand = 2 * (previous >> MultiplicandShift) + 1;
      int64_t value = 0;
      for (int p = 0; p < IirCoefs; ++p) {
        const int64_t d = word(iir, d_base + 4 * static_cast<uint32_t>(p));
        int64_t sum = previous - d * multiplicand;
        for (int m = 0; m <= p; ++m) {
          const int64_t b =
              sign_extend(word(iir, b_base + 4 * static_cast<uint32_t>(p - m)), GainBits);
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

void CondChain::output(int channel, uint64_t sample, int32_t* i, int32_t* q) const {
  const ChannelState& state = channels_[channel];
  *i = state.out_i[sample % OutputRing];
  *q = state.out_q[sample % OutputRing];
}

void CondChain::take_clips(int channel, uint32_t* clip_i, uint32_t* clip_q) {
  ChannelState& state = channels_[channel];
  *clip_i = state.clip_i;
  *clip_q = state.clip_q;
  state.clip_i = 0;
  state.clip_q = 0;
}

std::string CondChain::timing() const {
  std::string text;
  for (int group = 0; group < NumCoefGroups; ++group) {
    if (!text.empty()) text += ", ";
    text += std::string(GroupNames[group]) + " from E <= S+" + std::to_string(EffectLimit[group]);
  }
  return text;
}

}  // namespace kq
