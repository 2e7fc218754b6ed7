// =============================================================================
// kq_model_rdo.cpp : RDO announcement, arbitration and cancellation
// =============================================================================

#include <algorithm>

#include "kq_model.h"

namespace kq {

namespace {

constexpr unsigned LaneMeasChannel = 17;
constexpr unsigned LaneMeasStale = 25;
constexpr unsigned LaneReadout = 15;
constexpr uint64_t ArbitrationLead = 2;
constexpr uint64_t CutWindowEnd = 3;

}  // namespace

// =============================================================================
// Announcement
// =============================================================================

// The instruction that starts in cycle start, found by walking the schedule
// from the next start. SYNC, BAR and END end the walk, because the start
// after them is at least L_ANN + 1 cycles away once it is known.
bool Model::word_ahead(int channel, uint64_t start, uint64_t* found) {
  const Channel& state = channels_[channel];
  uint64_t at = 0;
  unsigned pc = 0;
  if (state.state == ChPrimed && !state.stopping) {
    at = state.start_cycle;
  } else if (state.state == ChRunning && state.wait == WaitNone) {
    at = state.next_start;
    pc = state.pc;
  } else {
    return false;
  }

  while (at <= start && pc < ProgDepth) {
    const uint64_t word = prog_[channel][state.bank][pc];
    if (at == start) {
      *found = word;
      return true;
    }
    const unsigned opcode = static_cast<unsigned>(field(word, 63, 60));
    uint64_t duration = 0;
    if (opcode >= OpSta && opcode <= OpStap) duration = field(word, 43, 28);
    if (opcode == OpRdo) duration = field(word, 31, 0);
    if (opcode == OpWait) duration = field(word, 43, 0);
    if (duration == 0 || legality(channel, word, false) != ErrNone) return false;
    at += duration;
    ++pc;
  }
  return false;
}

// Runs after every halt and stop of the cycle, because a channel announces
// nothing from the cycle it ends in. An illegal RDO is never announced.
void Model::rdo_announce() {
  const uint64_t start = cycle_ + LAnn;
  for (int channel = 0; channel < NumChannels; ++channel) {
    uint64_t word = 0;
    if (!word_ahead(channel, start, &word)) continue;
    if (field(word, 63, 60) != OpRdo || legality(channel, word, false) != ErrNone) continue;
    RdoEntry entry;
    entry.channel = channel;
    entry.announce = cycle_;
    entry.start = start;
    entry.input = static_cast<unsigned>(field(word, 43, 43));
    entry.bit = static_cast<unsigned>(field(word, 54, 50));
    entry.set = static_cast<unsigned>(field(word, 42, 41));
    entry.window = field(word, 31, 0);
    rdo_entries_.push_back(entry);
  }
}

// =============================================================================
// Arbitration in S - 2
// =============================================================================

// The lowest channel naming a bit owns it. A collision is reported ahead of
// a busy input, and a busy input ahead of host-update mode.
void Model::rdo_arbitrate() {
  std::vector<RdoEntry*> batch;
  for (RdoEntry& entry : rdo_entries_) {
    if (!entry.arbitrated && entry.start == cycle_ + ArbitrationLead) batch.push_back(&entry);
  }
  std::sort(batch.begin(), batch.end(),
            [](const RdoEntry* a, const RdoEntry* b) { return a->channel < b->channel; });

  for (size_t index = 0; index < batch.size(); ++index) {
    RdoEntry& entry = *batch[index];
    bool owner = true;
    bool input_taken = false;
    for (size_t lower = 0; lower < index; ++lower) {
      if (batch[lower]->bit == entry.bit) owner = false;
      if (batch[lower]->input == entry.input) input_taken = true;
    }

    const Input& input = inputs_[entry.input];
    bool busy = cycle_ < input.reset_end;
    for (const BusySpan& span : busy_spans_[entry.input]) {
      if (span.from <= entry.start && entry.start <= span.to && cycle_ < span.free_from) busy = true;
    }

    entry.arbitrated = true;
    entry.owner = owner;
    if (!owner || input_taken) {
      entry.code = ErrRdoCollision;
    } else if (busy) {
      entry.code = ErrRdoBusy;
    } else if (input.update) {
      entry.code = ErrRdoUpdateMode;
    }
    if (owner) entry.tag = next_tag_++;
    if (entry.code == ErrNone) {
      Input& locked = inputs_[entry.input];
      locked.mode_free_from = std::max(locked.mode_free_from, entry.start + 1);
    }
    if (owner && entry.code == ErrNone) {
      const uint64_t last = entry.start + input.ro_delay + entry.window - 1;
      const uint64_t free_from =
          entry.cancel == CancelCut ? entry.cut_cycle + CutWindowEnd : ~uint64_t{0};
      busy_spans_[entry.input].push_back({entry.start, last, free_from, entry.tag});
    }
  }
}

// =============================================================================
// Start cycle
// =============================================================================

// Every owner sets its pending flag and tag, so the marks other channels
// have already seen stay consistent whatever became of the RDO.
void Model::rdo_start() {
  std::vector<RdoEntry> due;
  for (auto entry = rdo_entries_.begin(); entry != rdo_entries_.end();) {
    if (entry->start == cycle_) {
      due.push_back(*entry);
      entry = rdo_entries_.erase(entry);
    } else {
      ++entry;
    }
  }
  std::sort(due.begin(), due.end(),
            [](const RdoEntry& a, const RdoEntry& b) { return a.channel < b.channel; });

  for (const RdoEntry& entry : due) {
    const unsigned lane = LaneMeasChannel + static_cast<unsigned>(entry.channel);
    if (!entry.arbitrated) {
      errors_.push_back("an RDO of channel " + std::to_string(entry.channel) +
                        " reached its start without arbitration");
      continue;
    }
    if (entry.code != ErrNone) {
      log_lane_event(lane, SrcMeas, entry.code, entry.bit);
      ++counts_.rejected;
      if (rejected_count_ != 0xffffffffu) ++rejected_count_;
    }
    if (!entry.owner) continue;

    OutcomeBit& bit = bits_[entry.bit];
    bit.pending = true;
    bit.tag = entry.tag;
    bit.record_tag = (bit.record_tag + 1) % CapTagCount;

    const bool rejected = entry.code != ErrNone;
    const bool no_window = entry.cancel == CancelReset ||
                           (entry.cancel == CancelCut && entry.start >= entry.cut_cycle + 2);
    if (rejected || no_window) {
      if (!rejected) {
        log_lane_event(lane, SrcMeas, ErrRdoCut, entry.bit);
        ++counts_.cut;
      }
      post_result(static_cast<int>(entry.input), entry.bit, entry.tag, cycle_, false, true);
      results_in_flight_.back().quiet = true;
      shots_.push_back({static_cast<int>(entry.input), entry.bit, cycle_, cycle_ + LDeliver, false,
                        true, rejected, !rejected, 0, 0, 0});
      continue;
    }

    Input& state = inputs_[entry.input];
    Window& window = state.window;
    if (window.active) {
      errors_.push_back("RDO of channel " + std::to_string(entry.channel) + " opens a window on input " +
                        std::to_string(entry.input) + " that still holds one");
    }
    window = Window();
    window.active = true;
    window.start = cycle_;
    window.open = cycle_ + state.ro_delay;
    window.last = window.open + entry.window - 1;
    window.bit = entry.bit;
    window.tag = entry.tag;
    window.record_tag = bit.record_tag;
    window.charge = (state.mode & 1) != 0;
    window.set = state.sets[entry.set];
    window.channel = entry.channel;
    window.end_at = entry.end_at;

    // The MODE lock keeps host-update mode out from the arbitration on.
    if (state.update) {
      errors_.push_back("model: input " + std::to_string(entry.input) +
                        " is in host-update mode at the start of an accepted RDO");
    }
  }
}

// True from an RDO's announcement to the end of its pulse
bool Model::rdo_in_flight(int channel) const {
  for (const RdoEntry& entry : rdo_entries_) {
    if (entry.channel == channel) return true;
  }
  for (const Input& input : inputs_) {
    const Window& window = input.window;
    if (window.active && window.channel == channel &&
        cycle_ <= window.start + (window.last - window.open)) {
      return true;
    }
  }
  return false;
}

// =============================================================================
// Cancellation
// =============================================================================

// A halt or stop in H cuts every RDO of the channel whose pulse has not
// ended. The window of one that starts by H + 1 is ended in H + 3.
void Model::rdo_cut(int channel) {
  const uint64_t cut = cycle_;
  auto free_span = [&](unsigned input, uint64_t tag) {
    for (BusySpan& span : busy_spans_[input]) {
      if (span.tag == tag) span.free_from = std::min(span.free_from, cut + CutWindowEnd);
    }
  };

  for (RdoEntry& entry : rdo_entries_) {
    if (entry.channel != channel || entry.cancel != CancelNone) continue;
    entry.cancel = CancelCut;
    entry.cut_cycle = cut;
    if (entry.start <= cut + 1) entry.end_at = cut + CutWindowEnd;
    if (entry.arbitrated) free_span(entry.input, entry.tag);
  }

  for (int input = 0; input < NumInputs; ++input) {
    Window& window = inputs_[input].window;
    if (!window.active || window.channel != channel) continue;
    const uint64_t pulse_end = window.start + (window.last - window.open);
    if (pulse_end < cut || window.end_at <= cut + CutWindowEnd) continue;
    window.end_at = cut + CutWindowEnd;
    free_span(static_cast<unsigned>(input), window.tag);
  }
}

// A readout reset ends the window in its first cycle R. Accepted RDOs that
// start in R or R + 1 open none, and later ones are rejected as busy.
void Model::readout_reset(int input) {
  Input& state = inputs_[input];
  if (state.window.active) {
    cover(cycle_ < state.window.open ? "ro_reset_window_scheduled" : "ro_reset_window_open");
    end_window(input, SrcRo0 + static_cast<unsigned>(input),
               LaneReadout + static_cast<unsigned>(input));
  }
  for (RdoEntry& entry : rdo_entries_) {
    if (static_cast<int>(entry.input) != input || !entry.arbitrated || !entry.owner ||
        entry.code != ErrNone) {
      continue;
    }
    // Every RDO left here starts in R or R + 1 and so never opens its
    // window, which wins over a cut that would end the window later.
    entry.cancel = CancelReset;
  }
  for (BusySpan& span : busy_spans_[input]) span.free_from = std::min(span.free_from, cycle_);
  state.reset_end = cycle_ + ReadoutResetCycles;
}

// The window takes in the samples of the cycle E that ends it and then
// yields one invalid result through the normal result path.
void Model::end_window(int input, unsigned source, unsigned lane) {
  Input& state = inputs_[input];
  log_lane_event(lane, source, ErrRdoCut, state.window.bit);
  ++counts_.cut;
  state.ending = state.window;
  state.ending.end_at = cycle_;
  state.window.active = false;
}

void Model::readout_early_ends() {
  for (int input = 0; input < NumInputs; ++input) {
    const Window& window = inputs_[input].window;
    if (window.active && window.end_at == cycle_) {
      end_window(input, SrcRo0 + static_cast<unsigned>(input),
                 LaneReadout + static_cast<unsigned>(input));
    }
  }
  for (auto& spans : busy_spans_) {
    spans.erase(std::remove_if(spans.begin(), spans.end(),
                               [&](const BusySpan& span) { return span.to < cycle_; }),
                spans.end());
  }
}

// =============================================================================
// Stale results
// =============================================================================

// A result is stale when a later RDO owns its bit by the delivery cycle.
// Ownership is arbitrated two cycles ahead, so it is known at the write.
void Model::results_written() {
  for (Result& result : results_in_flight_) {
    if (result.write_cycle != cycle_) continue;
    bool stale = bits_[result.bit].tag != result.tag;
    for (const RdoEntry& entry : rdo_entries_) {
      if (entry.arbitrated && entry.owner && entry.bit == result.bit &&
          entry.start <= result.deliver_cycle) {
        stale = true;
      }
    }
    if (!stale) continue;
    result.stale = true;
    if (result.quiet) continue;
    ++counts_.stale;
    if (stale_count_ != 0xffffffffu) ++stale_count_;
    log_lane_event(LaneMeasStale + static_cast<unsigned>(result.input), SrcMeas, ErrStaleResult,
                   result.bit);
  }
}

}  // namespace kq
