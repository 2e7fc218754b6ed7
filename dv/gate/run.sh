#!/usr/bin/env bash
# =============================================================================
# run.sh : gate-level reset and pulse checks
# =============================================================================

set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
syn=$(realpath -m "${SYN_DIR:-build/syn}")
out=$(realpath -m "${GATE_DIR:-build/gate}")
flow=${FLOW_HOME:-/opt/orfs/flow}
stdcell=$flow/platforms/asap7/verilog/stdcell

# Icarus is capped so that a netlist too large for the machine stops with an
# error rather than pushing other jobs out of memory.
memory_gb=${GATE_MEMORY_GB:-12}
memory_kb=$((memory_gb * 1024 * 1024))
run_limit=${GATE_TIME_LIMIT:-3600}

channel_netlist=$syn/kq_channel/results/asap7/kq_channel/base/1_2_yosys.v
top_netlist=$syn/kq_top/results/asap7/kq_top/base/1_2_yosys.v

for file in "$channel_netlist" "$top_netlist"; do
  if [ ! -f "$file" ]; then
    echo "FAIL gate: $file is missing, run make synth first"
    exit 1
  fi
done
for tool in iverilog vvp python3; do
  if ! command -v "$tool" >/dev/null; then
    echo "FAIL gate: $tool is not on PATH"
    exit 1
  fi
done
cells=("$stdcell"/*RVT*.v "$stdcell/empty.v")
models=("$root"/rtl/models/*.sv)

mkdir -p "$out"
passed=0
failed=0
results=()

echo "gate: channel netlist $channel_netlist"
echo "gate: top netlist $top_netlist"

# =============================================================================
# Steps
# =============================================================================

# record <name> <verdict> [text] adds one summary line and counts it.
record() {
  results+=("$(printf '%-40s %s' "$1" "$2${3:+  $3}")")
  echo "${results[-1]}"
  if [ "$2" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
}

# simulate <name> <pass line> <testbench> <netlist> <testbench module>
simulate() {
  local name=$1 pass=$2 bench=$3 netlist=$4 bench_top=$5
  local log=$out/$name.log
  local start=$(date +%s)
  (
    ulimit -v "$memory_kb"
    /usr/bin/time -v -o "$out/$name.time" \
      iverilog -g2012 -o "$out/$name.vvp" -s "$bench_top" \
      "$bench" "$netlist" "${models[@]}" "${cells[@]}" &&
      /usr/bin/time -v -a -o "$out/$name.time" \
        timeout "$run_limit" vvp -n "$out/$name.vvp"
  ) >"$log" 2>&1
  local verdict=FAIL
  grep -q "^$pass\$" "$log" && verdict=PASS
  record "$name" $verdict "$(printf '%5d s  %6s MB' $(($(date +%s) - start)) "$(peak_mb "$name")")"

  # every unknown output by name, and the end of a log that has no verdict
  grep '^unknown ' "$log" | sed 's/^/    /'
  if ! grep -qE '^(PASS|FAIL) ' "$log"; then
    tail -5 "$log" | sed 's/^/    /'
  fi
  [ $verdict = PASS ]
}

peak_mb() {
  awk -F': ' '/Maximum resident/ { if ($2 > m) m = $2 } END { printf "%d", m / 1024 }' \
    "$out/$1.time" 2>/dev/null
}

# reset_check <name> <netlist> <module>
reset_check() {
  local bench=$out/$1_tb.sv
  if ! python3 "$root/dv/gate/reset_tb.py" "$2" "$3" "$bench" >/dev/null; then
    record "$1" FAIL "(no testbench)"
    return 1
  fi
  simulate "$1" "PASS gate reset" "$bench" "$2" kq_gate_reset_tb
}

# link <target> [--only 0] puts the channel netlist into the top netlist.
link() {
  local target=$1
  shift
  python3 "$root/syn/netlist.py" link "$@" "$top_netlist" "$channel_netlist" "$target"
}

# kept_units <netlist> lists the kept modules below the netlist's top.
kept_units() {
  grep -oE '^module \\kq_[a-z_0-9]+\$[^ ]+' "$1" | sed 's/^module \\//' |
    grep -vE '^kq_channel\$'
}

# =============================================================================
# Channel alone
# =============================================================================

reset_check reset_channel "$channel_netlist" kq_channel_syn
channel_mb=$(peak_mb reset_channel)

# =============================================================================
# Netlist of the top level
# =============================================================================

# The full netlist holds eight channels. Its Icarus memory is estimated from
# the channel run, scaled by netlist size, and the top level with channel 0
# and seven shells that drive zero is run instead when it would not fit.
top_bytes=$(stat -c %s "$top_netlist")
channel_bytes=$(stat -c %s "$channel_netlist")
full_mb=
if [ "${channel_mb:-0}" -gt 0 ]; then
  full_mb=$(((top_bytes + 8 * channel_bytes) * channel_mb / channel_bytes))
  echo "gate: full linked netlist estimated at $full_mb MB in Icarus, cap $((memory_gb * 1024)) MB"
fi

full=$out/kq_top_linked.v
full_linked=0
single=$out/kq_top_channel0.v
if [ -n "$full_mb" ] && [ "$full_mb" -gt $((memory_gb * 1024)) ]; then
  record reset_top "NOT RUN" "estimated $full_mb MB is above GATE_MEMORY_GB=$memory_gb"
  record top_pulse "NOT RUN" "estimated $full_mb MB is above GATE_MEMORY_GB=$memory_gb"
  top=
elif link "$full"; then
  top=$full
  full_linked=1
else
  record reset_top FAIL "(no linked netlist)"
  record top_pulse FAIL "(no linked netlist)"
  top=
fi

if [ -n "$top" ]; then
  reset_check reset_top "$top" kq_top
  top_reset=$?
  simulate top_pulse "PASS gate top" "$root/dv/gate/kq_gate_top_tb.sv" "$top" kq_gate_top_tb
  top_pulse=$?
else
  top_reset=1
  top_pulse=1
fi

# =============================================================================
# Top level with channel 0 only
# =============================================================================

if [ $top_reset -ne 0 ] || [ $top_pulse -ne 0 ]; then
  echo "gate: the full netlist did not pass, so the top level runs with channel 0 only"
  if link "$single" --only 0; then
    [ $top_reset -ne 0 ] && reset_check reset_top_channel0 "$single" kq_top
    [ $top_pulse -ne 0 ] &&
      simulate top_pulse_channel0 "PASS gate top" "$root/dv/gate/kq_gate_top_tb.sv" "$single" \
        kq_gate_top_tb
  else
    record top_channel0 FAIL "(no linked netlist)"
  fi
fi

# =============================================================================
# Full netlist in Verilator
# =============================================================================

# Verilator has two states only. Every flop and macro word starts from a
# random value in place of X, so this run shows that reset brings all eight
# channels to a working state, not that every output is known.
verilator_seed=${GATE_SEED:-1}

# verilate <name> <netlist>
verilate() {
  local name=$1 netlist=$2
  local log=$out/$name.log
  local objects=$out/$name.obj
  local start=$(date +%s)
  if ! command -v verilator >/dev/null; then
    record "$name" FAIL "(verilator is not on PATH)"
    return 1
  fi
  rm -rf "$objects"
  (
    ulimit -v "$memory_kb"
    export TMPDIR=${TMPDIR:-/tmp}
    /usr/bin/time -v -o "$out/$name.time" \
      timeout "$run_limit" verilator --binary --timing -j 2 \
      -Wno-fatal -Wno-SPECIFYIGN -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique \
      --top-module kq_gate_full_tb -Mdir "$objects" -o "$name" \
      "$root/dv/gate/kq_gate_full.vlt" "$root/dv/gate/kq_gate_full_tb.sv" \
      "$netlist" "${models[@]}" "${cells[@]}" &&
      /usr/bin/time -v -a -o "$out/$name.time" \
        timeout "$run_limit" "$objects/$name" \
        +verilator+rand+reset+2 +verilator+seed+"$verilator_seed"
  ) >"$log" 2>&1
  local verdict=FAIL
  grep -q "^PASS gate full\$" "$log" && verdict=PASS
  record "$name" $verdict "$(printf '%5d s  %6s MB' $(($(date +%s) - start)) "$(peak_mb "$name")")"
  grep -E '^ERROR ' "$log" | head -20 | sed 's/^/    /'
  if ! grep -qE '^(PASS|FAIL) gate full' "$log"; then
    tail -5 "$log" | sed 's/^/    /'
  fi
  [ $verdict = PASS ]
}

if [ $full_linked -eq 1 ] || link "$full"; then
  verilate verilator_pulse "$full"
else
  record verilator_pulse FAIL "(no linked netlist)"
fi

# =============================================================================
# Kept units one by one
# =============================================================================

# Each unit compiles its whole netlist again, so this runs on request only.
if [ "${GATE_UNITS:-0}" = 1 ]; then
  for module in $(kept_units "$channel_netlist"); do
    reset_check "reset_unit_${module%%\$*}" "$channel_netlist" "$module"
  done
  for module in $(kept_units "$top_netlist"); do
    unit=${module%%\$*}
    [[ $module == *g_readout\[1\]* ]] && continue
    reset_check "reset_unit_$unit" "$top_netlist" "$module"
  done
fi

# =============================================================================
# Summary
# =============================================================================

echo
printf '%s\n' "${results[@]}"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
