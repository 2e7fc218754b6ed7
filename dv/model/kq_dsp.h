// =============================================================================
// kq_dsp.h : bit-exact arithmetic of the pulse datapath
// =============================================================================

#pragma once

#include <cstdint>

namespace kq {

constexpr int32_t SincosFull = 131071;

struct SinCos {
  int32_t sin;
  int32_t cos;
};

// rnd(x, n) = (x + 2^(n-1)) >>> n
inline int64_t rnd(int64_t value, int shift) {
  return (value + (int64_t{1} << (shift - 1))) >> shift;
}

inline int64_t clamp(int64_t value, int64_t low, int64_t high) {
  return value < low ? low : (value > high ? high : value);
}

inline int32_t sat16(int64_t value) { return static_cast<int32_t>(clamp(value, -32768, 32767)); }

// Quarter-wave tables
struct SincosTable {
  int32_t sine[256];
  int32_t cosine[256];
  int32_t sine_slope[256];
  int32_t cosine_slope[256];
};

const SincosTable& sincos_table();
SinCos sincos(uint32_t phase);

// Envelope interpolation step R(s)
uint32_t stretch_step(unsigned stretch);

}  // namespace kq
