#!/usr/bin/env bash
# =============================================================================
# run.sh : gate-level reset and pulse checks in Icarus
# =============================================================================

set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
syn=$(realpath -m "${SYN_DIR:-build/syn}")
out=$(realpath -m "${GATE_DIR:-build/gate}")
flow=${FLOW_HOME:-/opt/orfs/flow}
stdcell=$flow/platforms/asap7/verilog/stdcell

# Icarus is capped so that a netlist too large for the machine stops with an
# error rather than pushing other jobs out of memory.
memory_kb=$(( ${GATE_MEMORY_GB:-12} * 1024 * 1024 ))
run_limit=${GATE_TIME_LIMIT:-3600}

channel_netlist=$syn/kq_channel/results/asap7/kq_channel/base/1_2_yosys.v
top_netlist=$syn/kq_top/results/asap7/kq_top/base/1_2_yosys.v
linked_netlist=$syn/linked/kq_top.v

for file in "$channel_netlist" "$top_netlist" "$linked_netlist"; do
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

# =============================================================================
# Steps
# =============================================================================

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
  local peak
  peak=$(awk -F': ' '/Maximum resident/ { if ($2 > m) m = $2 } END { printf "%d", m / 1024 }' \
    "$out/$name.time" 2>/dev/null)
  local verdict=FAIL
  if grep -q "^$pass\$" "$log"; then
    verdict=PASS
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  results+=("$(printf '%-40s %s  %5d s  %6s MB' "$name" "$verdict" $(($(date +%s) - start)) "$peak")")
  echo "${results[-1]}"
  [ $verdict = PASS ]
}

# reset_check <name> <netlist> <module>
reset_check() {
  local bench=$out/$1_tb.sv
  if ! python3 "$root/dv/gate/reset_tb.py" "$2" "$3" "$bench" >/dev/null; then
    failed=$((failed + 1))
    results+=("$(printf '%-40s %s' "$1" "FAIL (no testbench)")")
    return 1
  fi
  simulate "$1" "PASS gate reset" "$bench" "$2" kq_gate_reset_tb
}

# kept_units <netlist> lists the kept modules below the netlist's top.
kept_units() {
  grep -oE '^module \\kq_[a-z_0-9]+\$[^ ]+' "$1" | sed 's/^module \\//' |
    grep -vE '^kq_channel\$'
}

# =============================================================================
# Reset from unknown values
# =============================================================================

reset_check reset_channel "$channel_netlist" kq_channel_syn

if ! reset_check reset_top "$linked_netlist" kq_top; then
  echo "gate: the linked netlist did not pass, so each kept unit is checked alone"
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
# Directed pulse through the top-level ports
# =============================================================================

if ! simulate top_pulse "PASS gate top" "$root/dv/gate/kq_gate_top_tb.sv" "$linked_netlist" \
  kq_gate_top_tb; then
  # Channels 1 to 7 are replaced by shells that drive zero, so that the netlist
  # of the top level and channel 0 fits the machine.
  echo "gate: the linked netlist did not pass, so channel 0 is run alone"
  python3 "$root/syn/netlist.py" link --only 0 "$top_netlist" "$channel_netlist" \
    "$out/kq_top_channel0.v" &&
    simulate top_pulse_channel0 "PASS gate top" "$root/dv/gate/kq_gate_top_tb.sv" \
      "$out/kq_top_channel0.v" kq_gate_top_tb
fi

# =============================================================================
# Summary
# =============================================================================

echo
printf '%s\n' "${results[@]}"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
