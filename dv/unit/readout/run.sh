#!/usr/bin/env bash
# =============================================================================
# run.sh : build the readout bench and run one of its checks
# =============================================================================

set -uo pipefail

check=$1
shift
build=${BUILD_DIR:-build/readout_tb}/$check
bench=$build/obj/Vkq_ro_demod_tb
here=dv/unit/readout

# Build
mkdir -p "$build"
if ! verilator --binary ${KQ_COVERAGE_DIR:+--coverage-line --coverage-user} --timing --assert -Wall \
  --x-initial unique --x-assign unique -j 2 \
  --Mdir "$build/obj" --top-module kq_ro_demod_tb \
  $here/kq_ro_demod_tb.vlt -f $here/kq_ro_demod_tb.f $here/kq_ro_demod_tb.sv \
  >"$build/build.log" 2>&1; then
  cat "$build/build.log"
  echo "FAIL readout_$check: build"
  # Status 3 tells the mutant runner that the bench did not build.
  exit 3
fi

# Check
case $check in
  exact)
    python3 $here/ro_exact.py --bench "$bench" --work "$build" "$@"
    ;;
  agreement)
    python3 $here/ro_agreement.py --bench "$bench" --work "$build" \
      --cases dv/tests/cases/readout_shots.txt "$@"
    ;;
  *)
    echo "FAIL readout_$check: unknown check"
    exit 1
    ;;
esac
