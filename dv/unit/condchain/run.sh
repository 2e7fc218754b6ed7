#!/usr/bin/env bash
# =============================================================================
# run.sh : build the conditioning chain bench and run one check
# =============================================================================

set -uo pipefail

check=$1
shift
here=dv/unit/condchain
build=${BUILD_DIR:-build/condchain_tb}/$check
bench=$build/obj/Vkq_condchain_tb

# Bound checkers
checkers=(dv/sva/kq_cond_chk.sv dv/sva/kq_iir_chk.sv dv/sva/kq_iir_loop_chk.sv)

# Build
mkdir -p "$build"
if ! verilator --binary ${KQ_COVERAGE_DIR:+--coverage-line --coverage-user} --timing --assert -Wall \
  --x-initial unique --x-assign unique -j 2 \
  --Mdir "$build/obj" --top-module kq_condchain_tb \
  $here/kq_condchain_tb.vlt -f $here/kq_condchain_tb.f \
  $here/kq_condchain_tb.sv "${checkers[@]}" \
  >"$build/build.log" 2>&1; then
  cat "$build/build.log"
  echo "FAIL condchain_$check: build"
  # Status 3 tells the test and mutant runners that the bench did not build.
  exit 3
fi

# Check
case $check in
  exact)
    python3 $here/cond_exact.py --bench "$bench" --work "$build" "$@"
    ;;
  scipy)
    python3 $here/cond_scipy.py --bench "$bench" --work "$build" "$@"
    ;;
  *)
    echo "FAIL condchain_$check: unknown check"
    exit 1
    ;;
esac
