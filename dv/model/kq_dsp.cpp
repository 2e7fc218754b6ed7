// =============================================================================
// kq_dsp.cpp : sine table and envelope step values
// =============================================================================

#include "kq_dsp.h"

#include <cmath>

namespace kq {

namespace {

// Round to nearest, ties away from zero
int32_t round_away(double value) { return static_cast<int32_t>(std::lround(value)); }

SincosTable build_table() {
  SincosTable table{};
  const double pi = std::acos(-1.0);
  const double full = SincosFull;
  for (int index = 0; index < 256; ++index) {
    const double theta = (index + 0.5) * pi / 512.0;
    table.sine[index] = round_away(full * std::sin(theta));
    table.cosine[index] = round_away(full * std::cos(theta));
    table.sine_slope[index] = round_away(2.0 * pi * full * std::sin(theta) / 128.0);
    table.cosine_slope[index] = round_away(2.0 * pi * full * std::cos(theta) / 128.0);
  }
  return table;
}

}  // namespace

const SincosTable& sincos_table() {
  static const SincosTable table = build_table();
  return table;
}

SinCos sincos(uint32_t phase) {
  const SincosTable& table = sincos_table();
  const unsigned quadrant = phase >> 30;
  const unsigned index = (phase >> 22) & 0xff;
  const int64_t residual = static_cast<int64_t>((phase >> 11) & 0x7ff) - 1024;

  const int64_t s = clamp(table.sine[index] + rnd(table.cosine_slope[index] * residual, 14),
                          -SincosFull, SincosFull);
  const int64_t c = clamp(table.cosine[index] - rnd(table.sine_slope[index] * residual, 14),
                          -SincosFull, SincosFull);

  switch (quadrant) {
    case 0:
      return {static_cast<int32_t>(s), static_cast<int32_t>(c)};
    case 1:
      return {static_cast<int32_t>(c), static_cast<int32_t>(-s)};
    case 2:
      return {static_cast<int32_t>(-s), static_cast<int32_t>(-c)};
    default:
      return {static_cast<int32_t>(-c), static_cast<int32_t>(s)};
  }
}

// round(65536 / s) with ties rounded up
uint32_t stretch_step(unsigned stretch) { return (2 * 65536 + stretch) / (2 * stretch); }

}  // namespace kq
