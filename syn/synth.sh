#!/usr/bin/env bash
# =============================================================================
# synth.sh : ASAP7 synthesis and slow-corner timing
# =============================================================================

set -uo pipefail
export TMPDIR=/tmp

top=${SYN_TOP:-kq_top}
root=$(cd "$(dirname "$0")/.." && pwd)
work=$(realpath -m "${SYN_DIR:-build/syn}/$top")
flow=${FLOW_HOME:-/opt/orfs/flow}

if [ ! -f "$flow/Makefile" ]; then
  echo "FAIL synth: no OpenROAD flow scripts in $flow"
  exit 1
fi
for tool in yosys openroad sta python3; do
  if ! command -v "$tool" >/dev/null; then
    echo "FAIL synth: $tool is not on PATH"
    exit 1
  fi
done

# The flow is a separate make, so settings of the calling make must not leak in.
unset MAKEFLAGS MFLAGS MAKELEVEL

orfs=(make --no-print-directory -C "$work" -f "$flow/Makefile"
  DESIGN_CONFIG="$root/syn/config.mk" KQ_TOP="$top" WORK_HOME="$work")

flow_var() {
  "${orfs[@]}" -s "print-$1" | sed -n "s/^$1: //p"
}

# =============================================================================
# Synthesis
# =============================================================================

# The flow does not track its settings, so every run starts from scratch.
rm -rf "$work"
mkdir -p "$work"

echo "synth: $top in $work"
if ! "${orfs[@]}" synth >"$work/flow.log" 2>&1; then
  grep -E 'ERROR|Error|error:' "$work/flow.log" | head -20
  echo "FAIL synth: flow stopped, see $work/flow.log"
  exit 1
fi

design=$(flow_var DESIGN_NAME)
results=$work/results/asap7/$top/base
stat=$work/reports/asap7/$top/base/synth_stat.txt

# =============================================================================
# Timing
# =============================================================================

if ! KQ_LIBS=$(flow_var WC_LIB_FILES) \
  KQ_NETLIST=$results/1_2_yosys.v \
  KQ_DESIGN=$design \
  KQ_SDC=$root/syn/constraint.sdc \
  KQ_REPORTS=$work/timing \
  sta -no_init -no_splash -exit "$root/syn/sta.tcl" >"$work/sta.log" 2>&1; then
  grep -E 'Error' "$work/sta.log" | head -20
  echo "FAIL synth: timing run stopped, see $work/sta.log"
  exit 1
fi

# =============================================================================
# Report
# =============================================================================

python3 "$root/scripts/syn_report.py" --timing "$work/timing" --stat "$stat"
