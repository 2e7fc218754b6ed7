// =============================================================================
// kq_model_cond.h : matrix, FIR, IIR and saturation of every channel
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "kq_isa.h"

namespace kq {

// =============================================================================
// Register window
// =============================================================================

constexpr uint32_t RegChIirD1 = 0x50;
constexpr uint32_t RegChIirB1 = 0x60;
constexpr uint32_t RegChIirD2 = 0x70;
constexpr uint32_t RegChIirB2 = 0x80;
constexpr uint32_t RegChQmcI = 0x90;
constexpr uint32_t RegChQmcQ = 0x94;
constexpr uint32_t RegChOffset = 0x98;
constexpr uint32_t RegChFirI = 0xa0;
constexpr uint32_t RegChFirQ = 0xc0;
constexpr uint32_t RegChCoefEnd = 0xe0;

constexpr int FirTaps = 16;
constexpr int IirSections = 2;
constexpr int IirCoefs = 4;
constexpr int CoefWords = (RegChCoefEnd - RegChIirD1) / 4;

enum CoefGroup { GroupMatrix, GroupOffset, GroupFir, GroupIir, NumCoefGroups };

// =============================================================================
// Chain
// =============================================================================

// One sample of stage 9 as the chain sees it
struct ChainInput {
  int32_t i = 0;
  int32_t q = 0;
  bool masked = true;
};

class CondChain {
 public:
  CondChain();

  // registers, written in the cycle the write takes effect
  static bool mapped(uint32_t offset);
  void reset(uint64_t cycle);
  void write(int channel, uint32_t offset, uint32_t data, uint64_t cycle);
  uint32_t read(int channel, uint32_t offset) const;
  bool identity(int channel) const;

  // Runs the four samples of start cycle t through stages 10 to 17. It is
  // called in cycle t + 17, once every coefficient those stages use is known.
  void process(int channel, uint64_t sample_cycle, const ChainInput input[Lanes], unsigned mode);

  // Saturated and masked sample n of a channel
  void output(int channel, uint64_t sample, int32_t* i, int32_t* q) const;
  void take_clips(int channel, uint32_t* clip_i, uint32_t* clip_q);
  std::string timing() const;

 private:
  struct Coefs {
    std::array<uint32_t, CoefWords> words{};
  };

  struct Version {
    uint64_t cycle;
    Coefs coefs;
  };

  struct ChannelState {
    std::array<std::array<int64_t, FirTaps>, 2> history{};  // x1 of I and Q, newest first
    std::array<int64_t, IirSections> state{};
    std::vector<int16_t> out_i;
    std::vector<int16_t> out_q;
    uint32_t clip_i = 0;
    uint32_t clip_q = 0;
  };

  static Coefs identity_coefs();
  const Coefs& coefs_at(int channel, uint64_t cycle) const;
  void prune_versions(int channel, uint64_t cycle);

  std::array<std::deque<Version>, NumChannels> versions_;
  std::array<ChannelState, NumChannels> channels_;
};

}  // namespace kq
