#!/usr/bin/env bash
# =============================================================================
# run.sh : build the capture testbench and run one test over its seeds
# =============================================================================
# Usage: dv/unit/capture/run.sh exact|drain SEED...  (from the repository root)
# BUILD_ROOT moves the build folder. Exit status 3 means the bench did not build.

set -uo pipefail

test=${1:?usage: run.sh exact|drain SEED...}
shift
bench=kq_capture_tb
build=${BUILD_ROOT:-build/capture_tb}/$test

# The capture package goes first, then the rest of the unit in name order.
sources=(rtl/capture/kq_capture_pkg.sv)
for file in rtl/capture/*.sv; do
  [ "$file" = rtl/capture/kq_capture_pkg.sv ] || sources+=("$file")
done
checkers=(dv/sva/kq_capture_chk.sv dv/sva/kq_cap_admit_chk.sv dv/sva/kq_cap_rule_chk.sv)

# Build
mkdir -p "$build"
if ! verilator --binary ${KQ_COVERAGE_DIR:+--coverage-line --coverage-user} --timing --assert -Wall -Wno-fatal \
  --x-initial unique --x-assign unique -j 2 \
  --Mdir "$build" --top-module "$bench" \
  dv/unit/capture/waivers.vlt \
  -f dv/unit/capture/kq_capture_tb.f "${sources[@]}" "${checkers[@]}" \
  "dv/unit/capture/$bench.sv" \
  >"$build/build.log" 2>&1; then
  cat "$build/build.log"
  echo "FAIL capture $test: build"
  exit 3
fi

# Seeds
failed=0
for seed in "$@"; do
  echo "seed $seed"
  if ! "$build/V$bench" +verilator+rand+reset+2 "+verilator+seed+$seed" \
    ${KQ_COVERAGE_DIR:+"+verilator+coverage+file+$KQ_COVERAGE_DIR/$bench.$seed.$$.dat"} "+test=$test"; then
    failed=$((failed + 1))
  fi
done

if [ $# -eq 0 ] || [ $failed -ne 0 ]; then
  echo "FAIL capture $test: $failed of $# seeds failed"
  exit 1
fi
echo "PASS capture $test: $# seeds"
