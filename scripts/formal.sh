#!/usr/bin/env bash
# =============================================================================
# formal.sh : run every SymbiYosys proof and count the results
# =============================================================================

set -uo pipefail
export TMPDIR=/tmp

root=$(cd "$(dirname "$0")/.." && pwd)
work=$(realpath -m "${FORMAL_DIR:-build/formal}")
limit=${FORMAL_TIMEOUT:-900}
# Half the cores by default, because each proof engine takes a core and yosys
# preparation runs beside it.
jobs=${FORMAL_JOBS:-$(( $(nproc) > 3 ? $(nproc) / 2 : 2 ))}

if ! command -v sby >/dev/null; then
  echo "FAIL formal: sby is not on PATH"
  echo "0 passed, 1 failed"
  exit 1
fi

mapfile -t proofs < <(find "$root/dv/formal" -name '*.sby' | sort)
if [ ${#proofs[@]} -eq 0 ]; then
  echo "FAIL formal: no proofs under dv/formal"
  echo "0 passed, 1 failed"
  exit 1
fi

# =============================================================================
# One proof
# =============================================================================

# Only an explicit PASS counts, so an undecided or cut proof fails.
run_one() {
  local sby_file=$1
  local name log start status seconds verdict
  name=$(basename "$sby_file" .sby)
  log=$work/$name.log
  start=$(date +%s)
  (cd "$(dirname "$sby_file")" &&
    timeout "$limit" sby -f "$sby_file" -d "$work/$name") >"$log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))

  if [ $status -eq 0 ] && grep -q 'DONE (PASS, rc=0)' "$log"; then
    echo "PASS $name (${seconds} s)" >"$work/$name.result"
  else
    verdict=$(grep -o 'DONE ([A-Z]*, rc=[0-9]*)' "$log" | tail -n 1)
    {
      echo "FAIL $name (${verdict:-no verdict, exit $status}, ${seconds} s, see $log)"
      grep -E 'failed assertion|counterexample' "$log" | head -n 5
    } >"$work/$name.result"
  fi
}

# =============================================================================
# All proofs, at most $jobs at a time
# =============================================================================

mkdir -p "$work"
rm -f "$work"/*.result

running=0
for sby_file in "${proofs[@]}"; do
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
  run_one "$sby_file" &
  running=$((running + 1))
done
wait

passed=0
failed=0
for sby_file in "${proofs[@]}"; do
  name=$(basename "$sby_file" .sby)
  if [ -f "$work/$name.result" ]; then
    cat "$work/$name.result"
    if grep -q '^PASS' "$work/$name.result"; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
    fi
  else
    echo "FAIL $name (no result)"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
