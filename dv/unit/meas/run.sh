#!/usr/bin/env bash
# =============================================================================
# run.sh : build the measurement-unit bench and run its seeds
# =============================================================================

set -uo pipefail

here=dv/unit/meas
bench=kq_meas_tb
name=meas_unit
if [ "${1:-}" = "--update-lock" ]; then
  bench=kq_update_lock_tb
  name=meas_update_lock
  shift
fi
build=${BUILD_DIR:-build/unit/meas}/$bench

# Build
mkdir -p "$build"
if ! verilator --binary ${KQ_COVERAGE_DIR:+--coverage-line --coverage-user} --timing --assert -Wall \
  --x-initial unique --x-assign unique -j 2 \
  --Mdir "$build/obj" --top-module $bench \
  $here/$bench.vlt -f $here/$bench.f $here/$bench.sv \
  >"$build/build.log" 2>&1; then
  cat "$build/build.log"
  echo "FAIL $name: build"
  exit 3
fi

# Seeds
failed=0
for seed in "$@"; do
  echo "seed $seed"
  if ! "$build/obj/V$bench" +verilator+rand+reset+2 "+verilator+seed+$seed" \
    ${KQ_COVERAGE_DIR:+"+verilator+coverage+file+$KQ_COVERAGE_DIR/$bench.$seed.$$.dat"}; then
    failed=$((failed + 1))
  fi
done

if [ $# -eq 0 ] || [ $failed -ne 0 ]; then
  echo "FAIL $name: $failed of $# seeds failed"
  exit 1
fi
echo "PASS $name: $# seeds"
