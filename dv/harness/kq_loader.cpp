// =============================================================================
// kq_loader.cpp : memory loads and readback in random burst shapes
// =============================================================================

#include <algorithm>

#include "kq_script.h"

namespace kq {

void Loader::load(uint32_t address, const std::vector<uint64_t>& words) {
  load(address, words, std::vector<unsigned>(words.size(), 0xff));
}

void Loader::load(uint32_t address, const std::vector<uint64_t>& words,
                  const std::vector<unsigned>& strobes) {
  MemMaster& mem = bench_->mem;
  std::mt19937_64& rng = bench_->rng;
  size_t index = 0;
  while (index < words.size()) {
    if (strobes[index] == 0) {
      ++index;
      continue;
    }

    // run of words to write, cut at 4 KB so no burst crosses the boundary
    const uint32_t here = address + static_cast<uint32_t>(8 * index);
    size_t run = 1;
    const size_t limit = std::min<size_t>(1 + rng() % 16, (0x1000 - (here & 0xfff)) / 8);
    while (run < limit && index + run < words.size() && strobes[index + run] != 0) ++run;

    const unsigned shape = static_cast<unsigned>(rng() % 8);
    std::vector<uint64_t> data(words.begin() + static_cast<long>(index),
                               words.begin() + static_cast<long>(index + run));
    std::vector<unsigned> strobe(strobes.begin() + static_cast<long>(index),
                                 strobes.begin() + static_cast<long>(index + run));
    if (shape == 0 && strobe[0] == 0xff) {
      // FIXED burst that builds the first word from two complementary strobes
      const unsigned part = static_cast<unsigned>(rng() & 0xff);
      mem.write(here, {data[0], data[0]}, {part, 0xffu & ~part}, 3, BurstFixed);
      run = 1;
    } else if (shape == 1) {
      // INCR burst with random strobes, completed by a second pass
      std::vector<unsigned> first(run);
      std::vector<unsigned> second(run);
      for (size_t beat = 0; beat < run; ++beat) {
        first[beat] = strobe[beat] & static_cast<unsigned>(rng() & 0xff);
        second[beat] = strobe[beat] & ~first[beat];
      }
      mem.write(here, data, first);
      mem.write(here, data, second);
    } else if (shape == 2) {
      // narrow INCR burst, two 32-bit beats per word
      std::vector<uint64_t> halves;
      std::vector<unsigned> lanes;
      for (size_t beat = 0; beat < run; ++beat) {
        halves.push_back(data[beat]);
        halves.push_back(data[beat]);
        lanes.push_back(strobe[beat] & 0x0f);
        lanes.push_back(strobe[beat] & 0xf0);
      }
      mem.write(here, halves, lanes, 2, BurstIncr);
    } else {
      mem.write(here, data, strobe);
    }
    index += run;
  }
  regions_.emplace_back(address, words.size());
  bench_->wait_idle();
}

void Loader::readback(uint32_t address, size_t words) {
  std::mt19937_64& rng = bench_->rng;
  size_t index = 0;
  while (index < words) {
    const uint32_t here = address + static_cast<uint32_t>(8 * index);
    const size_t limit = std::min<size_t>(1 + rng() % 16, (0x1000 - (here & 0xfff)) / 8);
    const size_t run = std::min(limit, words - index);
    if (rng() % 6 == 0) {
      bench_->mem.read(here, static_cast<unsigned>(1 + rng() % 3), 3, BurstFixed);
      bench_->mem.read(here, static_cast<unsigned>(run));
    } else if (rng() % 6 == 0) {
      bench_->mem.read(here, static_cast<unsigned>(2 * run), 2, BurstIncr);
    } else {
      bench_->mem.read(here, static_cast<unsigned>(run));
    }
    index += run;
  }
  bench_->wait_idle();
}

void Loader::readback_all() {
  for (const auto& [address, words] : regions_) readback(address, words);
}

}  // namespace kq
