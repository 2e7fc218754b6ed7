#!/usr/bin/env bash
# =============================================================================
# selftest.sh : build and run the reference model self-test
# =============================================================================

set -uo pipefail

out=${KQ_HARNESS_OUT:-build/harness}
mkdir -p "$out"
exec 9>"$out/.selftest.lock"
flock 9

if ! g++ -std=c++17 -O2 -Wall -Wextra -Idv/model -Idv/harness dv/model/kq_model_selftest.cpp \
  dv/harness/kq_cover.cpp dv/model/kq_isa.cpp dv/model/kq_dsp.cpp dv/model/kq_model.cpp \
  dv/model/kq_model_host.cpp dv/model/kq_model_readout.cpp dv/model/kq_model_rdo.cpp \
  dv/model/kq_model_cond.cpp dv/model/kq_model_stats.cpp dv/model/kq_model_capture.cpp \
  dv/model/kq_model_link.cpp \
  -o "$out/kq_model_selftest" >"$out/selftest.log" 2>&1; then
  cat "$out/selftest.log"
  echo "FAIL model self-test: build"
  # Status 3 tells the test and mutant runners that nothing was built.
  exit 3
fi
"$out/kq_model_selftest"
