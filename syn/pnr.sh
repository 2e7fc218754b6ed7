#!/usr/bin/env bash
# =============================================================================
# pnr.sh : ASAP7 layout of one unit or the release list
# =============================================================================

set -uo pipefail
export TMPDIR=/tmp

root=$(cd "$(dirname "$0")/.." && pwd)
base=$(realpath -m "${PNR_DIR:-build/pnr}")
flow=${FLOW_HOME:-/opt/orfs/flow}

if [ ! -f "$flow/Makefile" ]; then
  echo "FAIL pnr: no OpenROAD flow scripts in $flow"
  exit 1
fi
for tool in yosys openroad python3; do
  if ! command -v "$tool" >/dev/null; then
    echo "FAIL pnr: $tool is not on PATH"
    exit 1
  fi
done

unset MAKEFLAGS MFLAGS MAKELEVEL

syn=$(realpath -m "${SYN_DIR:-build/syn}")

flow_var() {
  make --no-print-directory -s -f "$flow/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    KQ_TOP=kq_sincos "print-$1" | sed -n "s/^$1: //p"
}

rtl_units=" $(flow_var KQ_PNR_RTL_UNITS) "
channel_units=" $(flow_var KQ_PNR_CHANNEL_UNITS) "
top_units=" $(flow_var KQ_PNR_TOP_UNITS) "
readout_units=" $(flow_var KQ_PNR_READOUT_UNITS) "
readout_keep=$(flow_var KQ_READOUT_KEEP)

if [ -n "${PNR_UNIT:-}" ]; then
  units=$PNR_UNIT
else
  units=$(flow_var KQ_PNR_UNITS)
fi
# A unit named twice would be laid out twice at once in the same folder.
units=$(echo $units | tr ' ' '\n' | awk '!seen[$0]++' | tr '\n' ' ')
if [ -z "${units// /}" ]; then
  echo "FAIL pnr: no units to run"
  exit 1
fi

# Units with interface ports are cut from the netlists of make synth, which
# must have been built from this RTL (see syn/synth.sh).
if ! rtl=$( (cd "$root" && cat $(sed -e 's://.*$::' -e '/^[[:space:]]*$/d' rtl/kq_rtl.f) \
  syn/kq_channel_syn.sv) | sha256sum | cut -d' ' -f1); then
  echo "FAIL pnr: cannot read the RTL listed in rtl/kq_rtl.f"
  exit 1
fi

# =============================================================================
# Layout per unit
# =============================================================================

# layout <unit> lays out one unit in $base/<unit> and returns non-zero when a
# step stops. The verdict is that of the report below.
layout() {
  local unit=$1
  local work=$base/$unit
  local logs=$work/logs/asap7/$unit/base
  local results=$work/results/asap7/$unit/base

  # The flow skips every step whose results exist, so a folder that cannot be
  # cleared would pass on the results of an earlier run.
  if ! rm -rf "$work"; then
    echo "FAIL pnr: $unit cannot clear $work"
    return 1
  fi
  mkdir -p "$work"
  echo "pnr: $unit in $work"

  # source of the unit
  local source_args=() module= built= kept
  if [[ $channel_units == *" $unit "* ]]; then
    module="$unit\$kq_channel_syn.u_channel.u_${unit#kq_}"
    built=$syn/kq_channel
  elif [[ $top_units == *" $unit "* ]]; then
    module="$unit\$kq_top.u_${unit#kq_}"
    built=$syn/kq_top
  elif [[ $readout_units == *" $unit "* ]]; then
    for kept in $readout_keep; do
      [[ $kept == "$unit\$"* ]] && module=$kept
    done
    built=$syn/kq_top
  elif [[ $rtl_units != *" $unit "* ]]; then
    echo "FAIL pnr: $unit is in no unit list of syn/config.mk"
    return 1
  fi
  if [[ $rtl_units != *" $unit "* ]]; then
    if [ ! -f "$built/rtl.sha256" ] || [ "$(cat "$built/rtl.sha256")" != "$rtl" ]; then
      echo "FAIL pnr: $unit needs a netlist in $built built from this RTL, run make synth"
      return 1
    fi
    local from=$built/results/asap7/${built##*/}/base/1_2_yosys.v
    if ! python3 "$root/syn/netlist.py" extract "$from" "$module" "$unit" "$work/$unit.v"; then
      echo "FAIL pnr: $unit needs the netlists of make synth"
      return 1
    fi
    source_args=(KQ_UNIT_NETLIST="$work/$unit.v")
  fi

  local start=$(date +%s) rc
  /usr/bin/time -v -o "$work/time.txt" \
    make --no-print-directory -C "$work" -f "$flow/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" KQ_TOP="$unit" WORK_HOME="$work" "${source_args[@]}" \
    "$logs/6_report.log" "$results/6_final.v" "$results/6_final.sdc" >"$work/flow.log" 2>&1
  rc=$?
  echo "pnr: $unit flow exit $rc after $(($(date +%s) - start)) s," \
    "peak $(awk -F': ' '/Maximum resident/ { printf "%d", $2 / 1024 }' "$work/time.txt") MB"
  if [ $rc -ne 0 ]; then
    grep -E '\[ERROR|Error:' "$work/flow.log" | head -20
    echo "FAIL pnr: $unit flow stopped, see $work/flow.log"
    return 1
  fi

  # The flow reports one corner only, so both are timed again on the final
  # parasitics.
  /usr/bin/time -v -o "$work/corners_time.txt" \
    make --no-print-directory -C "$work" -f "$flow/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" KQ_TOP="$unit" WORK_HOME="$work" "${source_args[@]}" \
    RUN_SCRIPT="$root/syn/pnr_corners.tcl" RUN_LOG_NAME_STEM=kq_corners run \
    >"$work/corners.log" 2>&1
  if [ $? -ne 0 ]; then
    grep -E '\[ERROR|Error:' "$work/corners.log" | head -20
    echo "FAIL pnr: $unit corner timing stopped, see $work/corners.log"
    return 1
  fi
}

# =============================================================================
# Units side by side
# =============================================================================

# A layout takes most of its memory in detailed routing. The units run side by
# side as long as the sum of their peaks in KQ_PNR_PEAK_GB stays within
# PNR_MEMORY_GB, by default 80 % of the machine's memory, and at most
# PNR_JOBS at a time, by default half the cores. The largest peaks start
# first, and a unit whose peak is over the budget runs alone. While the next
# unit in line does not fit, smaller ones may start in its place, but no more
# than PNR_JOBS of them, so that it is not held back for good.
budget=${PNR_MEMORY_GB:-$(awk '/MemTotal/ { printf "%d", $2 / 1048576 * 0.8 }' /proc/meminfo)}
max_jobs=${PNR_JOBS:-$(( $(nproc) > 3 ? $(nproc) / 2 : 1 ))}
declare -A peak=()
for entry in $(flow_var KQ_PNR_PEAK_GB); do
  peak[${entry%%:*}]=${entry#*:}
done
default_peak=$(flow_var KQ_PNR_PEAK_DEFAULT_GB)
for unit in $units; do
  peak[$unit]=${peak[$unit]:-$default_peak}
done

queue=($(for unit in $units; do echo "${peak[$unit]} $unit"; done |
  sort -k1,1nr -k2,2 | awk '{ print $2 }'))
echo "pnr: ${#queue[@]} units, at most $max_jobs at a time within $budget GB"

status=0
declare -A running=()
used=0
passed=0
while [ ${#queue[@]} -gt 0 ] || [ ${#running[@]} -gt 0 ]; do
  pick=-1
  if [ ${#queue[@]} -gt 0 ] && [ ${#running[@]} -lt "$max_jobs" ]; then
    for i in "${!queue[@]}"; do
      need=${peak[${queue[$i]}]}
      if [ ${#running[@]} -eq 0 ] || [ $((used + need)) -le "$budget" ]; then
        pick=$i
        break
      fi
      [ "$passed" -ge "$max_jobs" ] && break
    done
  fi
  if [ "$pick" -ge 0 ]; then
    unit=${queue[$pick]}
    if [ "$pick" -eq 0 ]; then passed=0; else passed=$((passed + 1)); fi
    queue=("${queue[@]:0:$pick}" "${queue[@]:$((pick + 1))}")
    layout "$unit" &
    running[$!]=$unit
    used=$((used + ${peak[$unit]}))
    continue
  fi
  wait -n -p done_pid
  [ $? -ne 0 ] && status=1
  unit=${running[$done_pid]}
  unset "running[$done_pid]"
  used=$((used - ${peak[$unit]}))
done

# =============================================================================
# Report
# =============================================================================

args=()
for unit in $units; do
  args+=("$base/$unit")
done
python3 "$root/scripts/pnr_report.py" "${args[@]}" || status=1

# A run of some units only is no release run, whatever its result.
left=0
for unit in $(flow_var KQ_PNR_UNITS); do
  [[ " $units " == *" $unit "* ]] || left=$((left + 1))
done
[ $left -gt 0 ] && echo "pnr: $left units of KQ_PNR_UNITS were not laid out in this run"
exit $status
