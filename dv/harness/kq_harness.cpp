// =============================================================================
// kq_harness.cpp : command line of the top-level testbench
// =============================================================================

#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <string>
#include <vector>

#include "kq_bench.h"
#include "kq_cover.h"
#include "kq_script.h"

namespace {

void usage() {
  printf(
      "usage: kq_harness --test NAME [--seed N | --seeds FIRST:LAST] [--cases DIR] [--regs FILE]\n"
      "                  [--capture CHANNEL --capture-file FILE.npy] [--limit CYCLES]\n"
      "                  [--gaps 0|1] [--backpressure 0|1] [--first-reset CYCLES] [--verbose]\n"
      "                  [+verilator+...]\n"
      "NAME is random, random_ro, random_cond, random_cap, random_link, latency, latency_cond or\n"
      "a .kqt file in the cases folder.\n");
}

bool parse_number(const std::string& text, uint64_t* value) {
  try {
    size_t used = 0;
    *value = std::stoull(text, &used, 0);
    return used == text.size();
  } catch (...) {
    return false;
  }
}

}  // namespace

int main(int argc, char** argv) {
  std::string test;
  std::string cases = "dv/tests/cases";
  std::vector<uint64_t> seeds;
  kq::BenchOptions options;
  int gaps = -1;
  int backpressure = -1;

  for (int index = 1; index < argc; ++index) {
    const std::string arg = argv[index];
    const bool more = index + 1 < argc;
    uint64_t number = 0;
    if (arg.rfind("+", 0) == 0) continue;
    if (arg == "--test" && more) {
      test = argv[++index];
    } else if (arg == "--seed" && more && parse_number(argv[index + 1], &number)) {
      seeds.push_back(number);
      ++index;
    } else if (arg == "--seeds" && more) {
      const std::string range = argv[++index];
      const size_t colon = range.find(':');
      uint64_t first = 0;
      uint64_t last = 0;
      if (colon == std::string::npos || !parse_number(range.substr(0, colon), &first) ||
          !parse_number(range.substr(colon + 1), &last) || last < first) {
        usage();
        return 2;
      }
      for (uint64_t seed = first; seed <= last; ++seed) seeds.push_back(seed);
    } else if (arg == "--cases" && more) {
      cases = argv[++index];
    } else if (arg == "--regs" && more) {
      options.regs = argv[++index];
    } else if (arg == "--capture" && more && parse_number(argv[index + 1], &number) && number < 8) {
      options.capture_channel = static_cast<int>(number);
      ++index;
    } else if (arg == "--capture-file" && more) {
      options.capture_file = argv[++index];
    } else if (arg == "--limit" && more && parse_number(argv[index + 1], &number)) {
      options.limit = number;
      ++index;
    } else if (arg == "--gaps" && more) {
      gaps = std::atoi(argv[++index]);
    } else if (arg == "--backpressure" && more) {
      backpressure = std::atoi(argv[++index]);
    } else if (arg == "--first-reset" && more && parse_number(argv[index + 1], &number) &&
               number >= 1 && number <= 1000) {
      options.first_reset = static_cast<int>(number);
      ++index;
    } else if (arg == "--verbose") {
      options.verbose = true;
    } else {
      usage();
      return 2;
    }
  }
  if (test.empty() || (options.capture_channel >= 0) != !options.capture_file.empty()) {
    usage();
    return 2;
  }
  if (seeds.empty()) seeds.push_back(1);

  const std::string path = cases + "/" + test + ".kqt";
  const bool generated = test == "random" || test == "random_ro" || test == "random_cond" ||
                         test == "random_cap" || test == "random_link" || test == "latency" ||
                         test == "latency_cond";
  if (!generated && !std::ifstream(path)) {
    printf("ERROR no test %s (looked for %s)\n", test.c_str(), path.c_str());
    return 2;
  }

  int failed = 0;
  for (uint64_t seed : seeds) {
    kq::BenchOptions run_options = options;
    run_options.seed = seed;
    if (seeds.size() > 1 && !options.capture_file.empty()) {
      const size_t dot = options.capture_file.rfind(".npy");
      run_options.capture_file = options.capture_file.substr(0, dot) + "_seed" +
                                 std::to_string(seed) + ".npy";
    }
    kq::Bench bench(run_options, argc, argv);

    // Seed 1 drives the host ports without gaps or backpressure, later seeds
    // with both.
    bench.gaps = gaps >= 0 ? gaps != 0 : seed > 1;
    bench.backpressure = backpressure >= 0 ? backpressure != 0 : seed > 1;

    if (test == "random" || test == "random_ro" || test == "random_cond" || test == "random_cap") {
      kq::run_random(&bench, test == "random_ro" || test == "random_cap", test == "random_cond",
                     test == "random_cap");
    } else if (test == "random_link") {
      kq::run_random_link(&bench);
    } else if (test == "latency" || test == "latency_cond") {
      kq::run_latency(&bench, test == "latency_cond");
    } else {
      kq::run_script(&bench, path);
    }
    if (bench.finish("top_" + test) != 0) ++failed;
  }
  if (!kq::write_covers("top_" + test)) ++failed;

  printf("%s top_%s: %zu seeds, %d failed\n", failed ? "FAIL" : "PASS", test.c_str(), seeds.size(),
         failed);
  return failed ? 1 : 0;
}
