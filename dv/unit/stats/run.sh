#!/usr/bin/env bash
# =============================================================================
# run.sh : build the statistics bench and run its checks
# =============================================================================

set -uo pipefail

here=dv/unit/stats
build=${BUILD_DIR:-build/unit/stats}
narrow_width=8

# Build
# The bench holds two copies of the unit and runs for seconds, so the C++ is
# built at -O1, which halves the compile time against the default -Os.
mkdir -p "$build"
if ! verilator --binary ${KQ_COVERAGE_DIR:+--coverage-line --coverage-user} --timing --assert -Wall \
  --x-initial unique --x-assign unique -j 2 -MAKEFLAGS OPT_FAST=-O1 \
  --Mdir "$build/obj" --top-module kq_stats_tb -GNarrowWidth=$narrow_width \
  $here/kq_stats_tb.vlt -f $here/kq_stats_tb.f $here/kq_stats_tb.sv \
  >"$build/build.log" 2>&1; then
  cat "$build/build.log"
  echo "FAIL stats_model: build"
  exit 3
fi

# Checks
python3 $here/stats_bench.py --bench "$build/obj/Vkq_stats_tb" \
  --narrow-width $narrow_width --work "$build/records" "$@"
