#!/usr/bin/env bash
# =============================================================================
# run.sh : build the NCO testbench and run one of its checks
# =============================================================================

set -uo pipefail

check=$1
shift
build=build/nco_tb/$check
bench=$build/obj/Vkq_nco_tb

# Build
mkdir -p "$build"
if ! verilator --binary ${KQ_COVERAGE_DIR:+--coverage-line --coverage-user} --timing --assert -Wall \
  --x-initial unique --x-assign unique -j 2 \
  --Mdir "$build/obj" --top-module kq_nco_tb \
  dv/unit/nco/kq_nco_tb.vlt -f dv/unit/nco/kq_nco_tb.f dv/unit/nco/kq_nco_tb.sv \
  >"$build/build.log" 2>&1; then
  cat "$build/build.log"
  echo "FAIL nco_$check: build"
  # Status 3 tells the mutant runner that the bench did not build.
  exit 3
fi

# Check
case $check in
  exact)
    python3 dv/unit/nco/nco_exact.py --bench "$bench" --work "$build" "$@"
    ;;
  spur)
    python3 dv/unit/nco/nco_spur.py --bench "$bench" --work "$build" \
      --cases dv/tests/cases/nco_spur_freqs.txt "$@"
    ;;
  *)
    echo "FAIL nco_$check: unknown check"
    exit 1
    ;;
esac
