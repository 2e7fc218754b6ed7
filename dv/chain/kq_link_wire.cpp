// =============================================================================
// kq_link_wire.cpp : one direction of a chip link hop
// =============================================================================

#include "kq_link_wire.h"

namespace kq {

void LinkWire::configure(int fixed, int latency) {
  fixed_ = fixed;
  latency_ = latency;
  valid_ = true;
}

void LinkWire::drop(uint64_t from, uint64_t cycles, int new_latency) {
  drops_.push_back({from, cycles, new_latency});
}

void LinkWire::slip(uint64_t at, int step) { slips_.push_back({at, step}); }

void LinkWire::flip(uint64_t at, unsigned mask) { flips_planned_.push_back({at, mask}); }

void LinkWire::flip_rate(double rate, uint64_t seed) {
  rate_ = rate;
  rng_.seed(seed);
}

void LinkWire::flip_frame(unsigned type, int skip, int word, unsigned mask) {
  frame_plans_.push_back({type, skip, word, mask, false, 0, 0});
}

void LinkWire::drop_frame(unsigned type, int skip, uint64_t cycles, int new_latency) {
  frame_plans_.push_back({type, skip, 2, 0, true, cycles, new_latency});
}

void LinkWire::receive(uint64_t cycle, uint16_t* word, bool* valid, unsigned* latency) {
  // valid drops and relocks
  for (const Drop& drop : drops_) {
    if (cycle >= drop.from && cycle < drop.from + drop.cycles) valid_ = false;
    if (cycle == drop.from + drop.cycles) {
      latency_ = drop.latency;
      valid_ = true;
    }
  }

  // elastic buffer slips, valid stays high
  for (const Slip& slip : slips_) {
    if (cycle == slip.at) latency_ += slip.step;
  }

  const uint64_t wire_delay = static_cast<uint64_t>(delay());
  uint16_t value = 0;
  if (valid_ && cycle >= wire_delay) value = history_[(cycle - wire_delay) % history_.size()];

  // bit errors
  for (const Flip& flip : flips_planned_) {
    if (cycle == flip.at && valid_) {
      value ^= static_cast<uint16_t>(flip.mask);
      ++flips_;
    }
  }
  if (rate_ > 0.0 && valid_ && std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < rate_) {
    value ^= static_cast<uint16_t>(1u << (rng_() % 16));
    ++flips_;
  }

  *word = valid_ ? value : 0;
  *valid = valid_;
  *latency = static_cast<unsigned>(latency_) & 0xff;
}

void LinkWire::send(uint64_t cycle, uint16_t word) {
  history_[cycle % history_.size()] = word;

  // frame tracking on the sent stream, to aim a fault at one frame
  if (frame_left_ > 0) {
    --frame_left_;
    return;
  }
  if ((word >> 4) != LinkStartMark) return;
  frame_left_ = LinkFrameWords - 1;
  const unsigned type = word & 0xf;
  for (auto plan = frame_plans_.begin(); plan != frame_plans_.end(); ++plan) {
    if (plan->type != type) continue;
    if (plan->skip > 0) {
      --plan->skip;
      continue;
    }
    const uint64_t arrival = cycle + static_cast<uint64_t>(delay());
    if (plan->drop) {
      drops_.push_back({arrival + static_cast<uint64_t>(plan->word), plan->cycles, plan->latency});
    } else {
      flips_planned_.push_back({arrival + static_cast<uint64_t>(plan->word), plan->mask});
    }
    ++frames_hit_;
    frame_plans_.erase(plan);
    break;
  }
}

}  // namespace kq
