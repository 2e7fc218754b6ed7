// =============================================================================
// kq_script.h : directed tests, the .kqt runner and the memory loader
// =============================================================================

#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "kq_bench.h"

namespace kq {

// Loads words through the AXI4 port in bursts of random shape. A strobe of
// zero for a word leaves it out.
class Loader {
 public:
  explicit Loader(Bench* bench) : bench_(bench) {}
  void load(uint32_t address, const std::vector<uint64_t>& words,
            const std::vector<unsigned>& strobes);
  void load(uint32_t address, const std::vector<uint64_t>& words);
  void readback(uint32_t address, size_t words);
  void readback_all();

 private:
  Bench* bench_;
  std::vector<std::pair<uint32_t, size_t>> regions_;
};

int run_script(Bench* bench, const std::string& path);
int run_random(Bench* bench, bool readout, bool conditioning = false, bool capture = false);
int run_latency(Bench* bench, bool coefficients = false);
int run_random_link(Bench* bench);

}  // namespace kq
