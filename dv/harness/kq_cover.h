// =============================================================================
// kq_cover.h : named cover counters of the testbench
// =============================================================================

#pragma once

#include <cstdint>
#include <map>
#include <string>

namespace kq {

void cover(const std::string& name, uint64_t count = 1);
uint64_t cover_count(const std::string& name);
std::map<std::string, uint64_t> cover_counts();

// Returns false when KQ_COVERAGE_DIR is set and the file can't be written.
bool write_covers(const std::string& test);

}  // namespace kq
