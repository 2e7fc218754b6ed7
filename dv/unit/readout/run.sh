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
here=dv/unit/readout

# Build, the input index of the demodulator given as $2
build_bench() {
  mkdir -p "$1"
  if ! verilator --binary ${KQ_COVERAGE_DIR:+--coverage-line --coverage-user} --timing --assert -Wall \
    --x-initial unique --x-assign unique -j 2 \
    --Mdir "$1/obj" --top-module $top ${2:+-GInput=$2} \
    $here/$top.vlt -f $here/kq_ro_demod_tb.f $here/$top.sv \
    >"$1/build.log" 2>&1; then
    cat "$1/build.log"
    echo "FAIL readout_$check: build"
    # Status 3 tells the mutant runner that the bench did not build.
    exit 3
  fi
}

# Check
case $check in
  exact)
    build_bench "$build"
    python3 $here/ro_exact.py --bench "$build/obj/V$top" --work "$build" "$@"
    ;;
  agreement)
    build_bench "$build"
    python3 $here/ro_agreement.py --bench "$build/obj/V$top" --work "$build" \
      --cases dv/tests/cases/readout_shots.txt "$@"
    ;;
  agreement_threshold)
    for input in 0 1; do
      build_bench "$build/input$input" $input
    done
    status=0
    for input in 0 1; do
      python3 $here/ro_agreement.py --bench "$build/input$input/obj/V$top" \
        --work "$build/input$input" --input $input --name readout_$check \
        --cases dv/tests/cases/readout_threshold_shots.txt "$@" || status=1
    done
    exit $status
    ;;
  end)
    build_bench "$build"
    "$build/obj/V$top" +verilator+rand+reset+2 "$@"
    ;;
  *)
    echo "FAIL readout_$check: unknown check"
    exit 1
    ;;
esac
