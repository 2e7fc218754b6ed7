#!/usr/bin/env bash
# =============================================================================
# run.sh : build a link testbench and run its seeds
# =============================================================================
# Usage: dv/unit/link/run.sh BENCH SEED...  (from the repository root)
# The file list is dv/unit/link/BENCH.f. Exit status 3 means the bench did not
# build. LINK_BUILD or BUILD_DIR moves the build.

set -uo pipefail

bench=$1
shift
build=${LINK_BUILD:-${BUILD_DIR:-build/unit/link}}/$bench
list=dv/unit/link/$bench.f

if [ ! -f "$list" ]; then
  echo "FAIL $bench: file list $list is missing"
  exit 3
fi

# Build
mkdir -p "$build"
if ! verilator --binary ${KQ_COVERAGE_DIR:+--coverage-line --coverage-user} --timing --assert -Wall \
  --x-initial unique --x-assign unique -j 2 \
  --Mdir "$build" --top-module "$bench" \
  -f "$list" "dv/unit/link/$bench.sv" \
  >"$build/build.log" 2>&1; then
  cat "$build/build.log"
  echo "FAIL $bench: build"
  exit 3
fi

# Seeds
failed=0
for seed in "$@"; do
  echo "seed $seed"
  if ! "$build/V$bench" +verilator+rand+reset+2 "+verilator+seed+$seed" \
    ${KQ_COVERAGE_DIR:+"+verilator+coverage+file+$KQ_COVERAGE_DIR/$bench.$seed.$$.dat"}; then
    failed=$((failed + 1))
  fi
done

if [ $# -eq 0 ] || [ $failed -ne 0 ]; then
  echo "FAIL $bench: $failed of $# seeds failed"
  exit 1
fi
echo "PASS $bench: $# seeds"
