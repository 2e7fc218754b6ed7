#!/usr/bin/env bash
# =============================================================================
# run.sh : build a common-block testbench and run its seeds
# =============================================================================

set -uo pipefail

bench=$1
shift
build=build/unit/common/$bench

# Build
mkdir -p "$build"
if ! verilator --binary ${KQ_COVERAGE_DIR:+--coverage-line --coverage-user} --timing --assert -Wall \
  --x-initial unique --x-assign unique -j 2 \
  --Mdir "$build" --top-module "$bench" \
  -f dv/unit/common/kq_common_tb.f "dv/unit/common/$bench.sv" \
  >"$build/build.log" 2>&1; then
  cat "$build/build.log"
  echo "FAIL $bench: build"
  # Status 3 tells the mutant runner that the bench did not build.
  exit 3
fi

# Seeds
if [ $# -eq 0 ]; then
  echo "FAIL $bench: no seeds given"
  exit 1
fi
for seed in "$@"; do
  echo "seed $seed"
  if ! "$build/V$bench" +verilator+rand+reset+2 "+verilator+seed+$seed" \
    ${KQ_COVERAGE_DIR:+"+verilator+coverage+file+$KQ_COVERAGE_DIR/$bench.$seed.$$.dat"}; then
    echo "FAIL $bench: seed $seed"
    exit 1
  fi
done
echo "PASS $bench: $# seeds"
