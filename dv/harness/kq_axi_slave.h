// =============================================================================
// kq_axi_slave.h : AXI4 slave memory on the capture master
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>

#include "kq_ports.h"

namespace kq {

class Bench;

class AxiSlave {
 public:
  explicit AxiSlave(Bench* bench) : bench_(bench) {}

  void drive(Inputs* in);
  void offer(Inputs* in) const;
  void observe(const Inputs& in, const Outputs& out);
  void drop();

  size_t outstanding() const { return bursts_.size(); }
  uint64_t bursts_accepted() const { return ordinal_; }
  uint64_t read64(uint64_t address) const;

  // Percent chance per cycle of AWREADY, WREADY and of raising BVALID, or
  // -1 for the seed's choice.
  int aw_ready = -1;
  int w_ready = -1;
  int b_valid = -1;
  bool hold_b = false;
  std::map<uint64_t, unsigned> errors;  // burst number, counted from 1, to its BRESP

 private:
  struct Burst {
    unsigned id = 0;
    uint64_t address = 0;
    unsigned length = 0;
    unsigned beats = 0;
    unsigned resp = 0;
    int handle = 0;
    uint64_t aw_cycle = 0;
  };

  struct Beat {
    std::array<uint64_t, 2> data;
    unsigned strobe;
    bool last;
  };

  int percent(int setting) const;
  void take_beat(const Beat& beat);
  void check_hold(const Inputs& in, const Outputs& out);

  Bench* bench_;
  std::deque<Burst> bursts_;
  std::deque<Beat> early_;
  std::map<uint64_t, std::array<uint64_t, 2>> memory_;
  uint64_t ordinal_ = 0;
  bool awready_ = false;
  bool wready_ = false;
  bool bvalid_ = false;
  unsigned bid_ = 0;
  unsigned bresp_ = 0;
  unsigned offer_bid_ = 0;
  bool aw_waiting_ = false;
  bool w_waiting_ = false;
  Outputs held_;
};

}  // namespace kq
