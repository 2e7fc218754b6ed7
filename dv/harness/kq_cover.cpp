// =============================================================================
// kq_cover.cpp : cover counters and their file
// =============================================================================

#include "kq_cover.h"

#include <unistd.h>

#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>

namespace kq {

namespace {

std::map<std::string, uint64_t>& counters() {
  static std::map<std::string, uint64_t> table;
  return table;
}

}  // namespace

void cover(const std::string& name, uint64_t count) { counters()[name] += count; }

uint64_t cover_count(const std::string& name) {
  const auto found = counters().find(name);
  return found == counters().end() ? 0 : found->second;
}

std::map<std::string, uint64_t> cover_counts() { return counters(); }

bool write_covers(const std::string& test) {
  const char* directory = std::getenv("KQ_COVERAGE_DIR");
  if (directory == nullptr || *directory == '\0') return true;

  // one file per process, because parallel tests share the folder
  const std::string path =
      std::string(directory) + "/" + test + "." + std::to_string(getpid()) + ".cover";
  std::ofstream file(path);
  for (const auto& [name, count] : counters()) file << name << ' ' << count << '\n';
  file.close();
  if (!file) {
    printf("ERROR cover counters could not be written to %s\n", path.c_str());
    return false;
  }
  return true;
}

}  // namespace kq
