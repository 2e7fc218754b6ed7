// =============================================================================
// kq_model_stats.cpp : per-bit statistics and pair correlators
// =============================================================================

#include "kq_model_stats.h"

#include <limits>

#include "kq_model.h"

namespace kq {

namespace {

constexpr uint32_t PairMask = 0x00011f1f;
constexpr uint32_t SnapshotEnd = RegStatsSumQHi + 4;
constexpr uint32_t PairEnd = RegStatsPair + 4 * NumCorrelators;
constexpr uint32_t JointEnd = RegStatsJoint + 16 * NumCorrelators;

uint32_t count(uint32_t value) { return value == 0xffffffffu ? value : value + 1; }

int64_t accumulate(int64_t total, int64_t add) {
  const __int128 sum = static_cast<__int128>(total) + add;
  if (sum > std::numeric_limits<int64_t>::max()) return std::numeric_limits<int64_t>::max();
  if (sum < std::numeric_limits<int64_t>::min()) return std::numeric_limits<int64_t>::min();
  return static_cast<int64_t>(sum);
}

}  // namespace

void StatsModel::reset() {
  for (Counters& counters : counters_) counters = Counters();
  for (Correlator& correlator : correlators_) correlator = Correlator();
  for (auto& joint : joint_before_) joint.fill(0);
  delivered_ = 0;
  select_ = 0;
  snapshot_ = Snapshot();
  snapshot_.care.fill(0xffffffff);
  snapshot_after_ = snapshot_;
  snapshot_open_ = false;
}

// =============================================================================
// Registers
// =============================================================================

bool StatsModel::mapped(uint32_t offset) {
  return offset < SnapshotEnd || (offset >= RegStatsPair && offset < PairEnd) ||
         (offset >= RegStatsJoint && offset < JointEnd);
}

StatsModel::Snapshot StatsModel::snap(unsigned bit) const {
  const Counters& counters = counters_[bit];
  const uint64_t sum_i = static_cast<uint64_t>(counters.sum_i);
  const uint64_t sum_q = static_cast<uint64_t>(counters.sum_q);
  const uint32_t counts_care = counters.counts_known ? 0xffffffff : 0;
  const uint32_t sums_care = counters.sums_known && counters.counts_known ? 0xffffffff : 0;
  Snapshot snapshot;
  snapshot.words = {counters.shots,
                    counters.ones,
                    counters.invalids,
                    static_cast<uint32_t>(sum_i),
                    static_cast<uint32_t>(sum_i >> 32),
                    static_cast<uint32_t>(sum_q),
                    static_cast<uint32_t>(sum_q >> 32)};
  snapshot.care = {0xffffffff, counts_care, counts_care, sums_care, sums_care, sums_care, sums_care};
  return snapshot;
}

// A write lands in the cycle it takes effect, before that cycle's deliveries.
void StatsModel::write(uint32_t offset, uint32_t data) {
  if (offset == RegStatsClear && (data & 1)) {
    for (Counters& counters : counters_) counters = Counters();
    for (Correlator& correlator : correlators_) {
      correlator.joint.fill(0);
      correlator.known.fill(true);
    }
  } else if (offset == RegStatsSelect) {
    select_ = data & (NumResultBits - 1);
    snapshot_ = snap(select_);
    snapshot_open_ = true;
  } else if (offset >= RegStatsPair && offset < PairEnd) {
    // A new pair starts with both sides stale.
    Correlator& correlator = correlators_[(offset - RegStatsPair) / 4];
    correlator.pair = data & PairMask;
    correlator.fresh_a = false;
    correlator.fresh_b = false;
  } else if (offset >= RegStatsJoint && offset < JointEnd) {
    const uint32_t index = (offset - RegStatsJoint) / 4;
    correlators_[index / 4].joint[index % 4] = 0;
    correlators_[index / 4].known[index % 4] = true;
  }
}

// A snapshot or joint count may show the state before or after the
// deliveries of the cycle it was taken in.
uint32_t StatsModel::read(uint32_t offset, RegResult* result) const {
  if (offset == RegStatsClear) return 0;
  if (offset == RegStatsSelect) return select_;
  if (offset < SnapshotEnd) {
    const size_t word = (offset - RegStatsShots) / 4;
    result->care = snapshot_.care[word] & snapshot_after_.care[word];
    result->alt_valid = true;
    result->alt_data = snapshot_after_.words[word];
    return snapshot_.words[word];
  }
  if (offset < PairEnd) return correlators_[(offset - RegStatsPair) / 4].pair;
  const uint32_t index = (offset - RegStatsJoint) / 4;
  const Correlator& correlator = correlators_[index / 4];
  if (!correlator.known[index % 4]) result->care = 0;
  result->alt_valid = true;
  result->alt_data = joint_before_[index / 4][index % 4];
  return correlator.joint[index % 4];
}

// =============================================================================
// Deliveries
// =============================================================================

void StatsModel::begin() {
  delivered_ = 0;
  for (int index = 0; index < NumCorrelators; ++index) joint_before_[index] = correlators_[index].joint;
}

void StatsModel::deliver(const Delivery& delivery) {
  Counters& counters = counters_[delivery.bit];
  delivered_ |= 1u << delivery.bit;
  counters.shots = count(counters.shots);
  if (!delivery.value_known) counters.counts_known = false;
  if (delivery.invalid) {
    counters.invalids = count(counters.invalids);
    return;
  }
  if (delivery.value) counters.ones = count(counters.ones);
  if (!delivery.sums_known) counters.sums_known = false;
  counters.sum_i = accumulate(counters.sum_i, delivery.sum_i);
  counters.sum_q = accumulate(counters.sum_q, delivery.sum_q);
}

// Correlators see the outcome register after the cycle's deliveries and
// the pending flags of the RDOs that start in it.
void StatsModel::settle(uint32_t pending, uint32_t value, uint32_t invalid, uint32_t unknown) {
  for (Correlator& correlator : correlators_) {
    if (!((correlator.pair >> 16) & 1)) {
      correlator.fresh_a = false;
      correlator.fresh_b = false;
      continue;
    }
    const unsigned a = correlator.pair & 0x1f;
    const unsigned b = (correlator.pair >> 8) & 0x1f;
    correlator.fresh_a |= ((delivered_ >> a) & 1) != 0;
    correlator.fresh_b |= ((delivered_ >> b) & 1) != 0;
    if (!correlator.fresh_a || !correlator.fresh_b || ((pending >> a) & 1) || ((pending >> b) & 1)) {
      continue;
    }
    correlator.fresh_a = false;
    correlator.fresh_b = false;
    if (((unknown >> a) & 1) || ((unknown >> b) & 1)) correlator.known.fill(false);
    if (((invalid >> a) & 1) || ((invalid >> b) & 1)) continue;
    const unsigned joint = 2 * ((value >> a) & 1) + ((value >> b) & 1);
    correlator.joint[joint] = count(correlator.joint[joint]);
  }
  if (snapshot_open_) {
    snapshot_after_ = snap(select_);
    snapshot_open_ = false;
  }
}

}  // namespace kq
