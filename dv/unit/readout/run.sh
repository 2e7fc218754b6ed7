#!/usr/bin/env bash
# =============================================================================
# run.sh : build the readout bench and run one of its checks
# =============================================================================

set -uo pipefail

check=$1
shift
build=${BUILD_DIR:-build/readout_tb}/$check
top=kq_ro_demod_tb
[ "$check" = end ] && top=kq_ro_end_tb
bench=$build/obj/V$top
here=dv/unit/readout

# Build
mkdir -p "$build"
if ! verilator --binary ${KQ_COVERAGE_DIR:+--coverage-line --coverage-user} --timing --assert -Wall \
  --x-initial unique --x-assign unique -j 2 \
  --Mdir "$build/obj" --top-module $top \
  $here/$top.vlt -f $here/kq_ro_demod_tb.f $here/$top.sv \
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
  end)
    "$bench" +verilator+rand+reset+2 "$@"
    ;;
  *)
    echo "FAIL readout_$check: unknown check"
    exit 1
    ;;
esac
