#!/usr/bin/env bash
# =============================================================================
# elab.sh : Yosys elaboration with latch, loop and driver checks
# =============================================================================

set -uo pipefail
export TMPDIR=/tmp

top=${TOP:-kq_top}
rtl_list=${RTL_F:-rtl/kq_rtl.f}
out=${ELAB_DIR:-build/elab}
macros=(fakeram7_256x256 fakeregfile_64x64)
failed=0

report() {
  if [ "$2" -eq 0 ]; then
    echo "PASS elab $1"
  else
    echo "FAIL elab $1 ($2 found, see $out)"
    failed=1
  fi
}

if ! command -v yosys >/dev/null; then
  echo "FAIL elab: yosys is not on PATH"
  exit 1
fi
if [ ! -f "$rtl_list" ]; then
  echo "FAIL elab: file list $rtl_list is missing"
  exit 1
fi
mkdir -p "$out"

# ===========================================================================
# Elaboration
# ===========================================================================

# The macro models are read for their ports only, so synthesis sees black boxes.
blackbox=()
models=()
for macro in "${macros[@]}"; do
  blackbox+=(--blackboxed-module "$macro")
  models+=("rtl/models/$macro.sv")
done

script="read_slang --top $top ${blackbox[*]} -f $rtl_list ${models[*]}
hierarchy -check -top $top
proc
tee -q -o $out/latches.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
tee -q -o $out/async.txt select -list t:\$adff t:\$adffe t:\$aldff t:\$aldffe t:\$dffsr t:\$dffsre
tee -q -o $out/check.txt check -noinit"

if ! yosys -q -l "$out/yosys.log" -p "$script" >/dev/null 2>&1; then
  grep -E 'ERROR|error:' "$out/yosys.log" | head -20
  echo "FAIL elab read"
  exit 1
fi
echo "PASS elab read"

# ===========================================================================
# Checks
# ===========================================================================

count() {
  grep -c -E "$1" "$2"
}

report latches "$(grep -c . "$out/latches.txt")"
report "asynchronous resets" "$(grep -c . "$out/async.txt")"
report "combinational loops" "$(count '^Warning: found logic loop' "$out/check.txt")"
report "undriven nets" "$(count '^Warning: .* has no driver' "$out/check.txt")"
report "multiple drivers" "$(count '^Warning: multiple conflicting drivers' "$out/check.txt")"
report "initial values" "$(count "^Warning: .*'init' attribute" "$out/check.txt")"
report "other warnings" "$(grep -E '^Warning:' "$out/check.txt" | grep -c -v -E \
  "found logic loop|has no driver|multiple conflicting drivers|'init' attribute")"

exit $failed
