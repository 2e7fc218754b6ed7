// =============================================================================
// kq_model_stats.h : per-bit statistics and pair correlators
// =============================================================================

#pragma once

#include <array>
#include <cstdint>

#include "kq_isa.h"

namespace kq {

struct RegResult;

// =============================================================================
// Register window
// =============================================================================

constexpr uint32_t RegStatsBase = 0x3100;
constexpr uint32_t RegStatsClear = 0x00;
constexpr uint32_t RegStatsSelect = 0x04;
constexpr uint32_t RegStatsShots = 0x08;
constexpr uint32_t RegStatsOnes = 0x0c;
constexpr uint32_t RegStatsInvalids = 0x10;
constexpr uint32_t RegStatsSumILo = 0x14;
constexpr uint32_t RegStatsSumIHi = 0x18;
constexpr uint32_t RegStatsSumQLo = 0x1c;
constexpr uint32_t RegStatsSumQHi = 0x20;
constexpr uint32_t RegStatsPair = 0x40;
constexpr uint32_t RegStatsJoint = 0x80;

constexpr int NumCorrelators = 8;
constexpr int NumSnapshotWords = 7;

// One delivery of a result to its bit, as the outcome register takes it
struct Delivery {
  unsigned bit;
  bool value;
  bool invalid;
  bool sums_known;  // false for charge sensing and for results from unknown weights
  bool value_known;
  int64_t sum_i;
  int64_t sum_q;
};

// =============================================================================
// Statistics
// =============================================================================

class StatsModel {
 public:
  StatsModel() { reset(); }
  void reset();

  static bool mapped(uint32_t offset);
  void write(uint32_t offset, uint32_t data);
  uint32_t read(uint32_t offset, RegResult* result) const;

  // Within one cycle: begin(), every delivery, then settle() with the
  // outcome register after the deliveries.
  void begin();
  void deliver(const Delivery& delivery);
  void settle(uint32_t pending, uint32_t value, uint32_t invalid, uint32_t unknown);

 private:
  struct Counters {
    uint32_t shots = 0;
    uint32_t ones = 0;
    uint32_t invalids = 0;
    int64_t sum_i = 0;
    int64_t sum_q = 0;
    bool counts_known = true;
    bool sums_known = true;
  };

  struct Correlator {
    uint32_t pair = 0;
    bool fresh_a = false;
    bool fresh_b = false;
    std::array<uint32_t, 4> joint{};
    std::array<bool, 4> known{true, true, true, true};
  };

  struct Snapshot {
    std::array<uint32_t, NumSnapshotWords> words{};
    std::array<uint32_t, NumSnapshotWords> care{};
  };

  Snapshot snap(unsigned bit) const;

  std::array<Counters, NumResultBits> counters_;
  std::array<Correlator, NumCorrelators> correlators_;
  std::array<std::array<uint32_t, 4>, NumCorrelators> joint_before_{};
  uint32_t delivered_ = 0;
  unsigned select_ = 0;
  Snapshot snapshot_;
  Snapshot snapshot_after_;
  bool snapshot_open_ = false;
};

}  // namespace kq
