// =============================================================================
// kq_link_wire.h : one direction of a chip link hop
// =============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <random>
#include <vector>

#include "kq_isa.h"

namespace kq {


// The delay of a word is the fixed part plus the receive latency the
// receiver is told, so every change of the latency moves the words with it.
class LinkWire {
 public:
  LinkWire() = default;
  LinkWire(int fixed, int latency) { configure(fixed, latency); }

  void configure(int fixed, int latency);

  // fault plans, all in cycles of the receiver's input
  void drop(uint64_t from, uint64_t cycles, int new_latency);
  void slip(uint64_t at, int step);
  void flip(uint64_t at, unsigned mask);
  void flip_rate(double rate, uint64_t seed);
  void flip_frame(unsigned type, int skip, int word, unsigned mask);
  void drop_frame(unsigned type, int skip, uint64_t cycles, int new_latency);

  // per cycle: the receive side of cycle, then the word sent in it
  void receive(uint64_t cycle, uint16_t* word, bool* valid, unsigned* latency);
  void send(uint64_t cycle, uint16_t word);

  int fixed() const { return fixed_; }
  int latency() const { return latency_; }
  int delay() const { return fixed_ + latency_; }
  bool valid() const { return valid_; }
  uint64_t flips() const { return flips_; }
  uint64_t frames_hit() const { return frames_hit_; }

 private:
  struct Drop {
    uint64_t from;
    uint64_t cycles;
    int latency;
  };
  struct Slip {
    uint64_t at;
    int step;
  };
  struct Flip {
    uint64_t at;
    unsigned mask;
  };
  struct FramePlan {
    unsigned type;
    int skip;
    int word;
    unsigned mask;
    bool drop;
    uint64_t cycles;
    int latency;
  };

  int fixed_ = 1;
  int latency_ = 0;
  bool valid_ = true;
  std::vector<uint16_t> history_ = std::vector<uint16_t>(1024, 0);
  std::vector<Drop> drops_;
  std::vector<Slip> slips_;
  std::vector<Flip> flips_planned_;
  std::vector<FramePlan> frame_plans_;
  double rate_ = 0.0;
  std::mt19937_64 rng_;
  int frame_left_ = 0;
  uint64_t flips_ = 0;
  uint64_t frames_hit_ = 0;
};

}  // namespace kq
