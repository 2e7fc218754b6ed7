#!/usr/bin/env bash
# =============================================================================
# synth.sh : hierarchical ASAP7 synthesis and slow-corner timing
# =============================================================================

set -uo pipefail
export TMPDIR=/tmp

top=${SYN_TOP:-kq_top}
root=$(cd "$(dirname "$0")/.." && pwd)
base=$(realpath -m "${SYN_DIR:-build/syn}")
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

# =============================================================================
# Steps
# =============================================================================

# run_flow <name> <top> [settings...] synthesizes into $base/<name>.
run_flow() {
  local name=$1 design=$2
  shift 2
  local work=$base/$name
  rm -rf "$work"
  mkdir -p "$work"
  echo "synth: $name in $work"
  local start=$(date +%s)
  (cd "$root" && git describe --always --dirty 2>/dev/null) >"$work/commit.txt"
  /usr/bin/time -v -o "$work/time.txt" \
    make --no-print-directory -C "$work" -f "$flow/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" KQ_TOP="$design" WORK_HOME="$work" "$@" \
    "$work/results/asap7/$design/base/1_2_yosys.v" >"$work/flow.log" 2>&1
  local rc=$?
  echo "synth: $name took $(($(date +%s) - start)) s, peak $(peak_mb "$work/time.txt") MB"
  if [ $rc -ne 0 ]; then
    grep -E 'ERROR|Error|error:' "$work/flow.log" | head -20
    echo "FAIL synth: $name flow stopped, see $work/flow.log"
    exit 1
  fi
}

# run_sta <name> <netlist> <design>
run_sta() {
  local work=$base/$1
  mkdir -p "$work"
  local libs
  libs=$(make --no-print-directory -s -f "$flow/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    KQ_TOP=kq_channel print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
  if [ -z "$libs" ]; then
    echo "FAIL synth: no slow-corner libraries from the flow"
    exit 1
  fi
  local start=$(date +%s)
  if ! KQ_LIBS=$libs KQ_NETLIST=$2 KQ_DESIGN=$3 KQ_SDC=$root/syn/constraint.sdc \
    KQ_REPORTS=$work/timing /usr/bin/time -v -o "$work/sta_time.txt" \
    sta -no_init -no_splash -exit "$root/syn/sta.tcl" >"$work/sta.log" 2>&1; then
    grep -E 'Error' "$work/sta.log" | head -20
    echo "FAIL synth: timing run stopped, see $work/sta.log"
    exit 1
  fi
  echo "synth: timing of $1 took $(($(date +%s) - start)) s, peak $(peak_mb "$work/sta_time.txt") MB"
}

peak_mb() {
  awk -F': ' '/Maximum resident set size/ { printf "%d", $2 / 1024 }' "$1"
}

netlist() {
  echo "$base/$1/results/asap7/$2/base/1_2_yosys.v"
}

stat() {
  echo "$base/$1/reports/asap7/$2/base/synth_stat.txt"
}

# Hash of the RTL that a netlist was built from. syn/pnr.sh cuts units only
# from a netlist whose rtl.sha256 matches the RTL it is run on. It is taken
# before synthesis starts, so that an edit during the run leaves a mismatch.
rtl_stamp() {
  (cd "$root" && cat $(sed -e 's://.*$::' -e '/^[[:space:]]*$/d' rtl/kq_rtl.f) \
    syn/kq_channel_syn.sv) | sha256sum | cut -d' ' -f1
}

begin=$(date +%s)
rtl=$(rtl_stamp)

# =============================================================================
# One channel or one unit
# =============================================================================

if [ "$top" != kq_top ]; then
  run_flow "$top" "$top"
  echo "$rtl" >"$base/$top/rtl.sha256"
  design=$top
  [ "$top" = kq_channel ] && design=kq_channel_syn
  run_sta "$top" "$(netlist "$top" "$top")" "$design"
  python3 "$root/scripts/syn_report.py" --timing "$base/$top/timing" \
    --stat "$(stat "$top" "$top")"
  exit $?
fi

# =============================================================================
# Channel, top level around channel shells, link
# =============================================================================

# The channel and the top level around channel shells are independent, so they
# run side by side. A channel netlist whose stamp matches the sources is kept,
# because the channel alone takes over an hour.
stamp=$(cd "$root" && cat $(sed -e 's://.*$::' -e '/^[[:space:]]*$/d' rtl/kq_rtl.f) \
  syn/config.mk syn/constraint.sdc syn/kq_channel_syn.sv | sha256sum | cut -d' ' -f1)
channel_stamp=$base/kq_channel/sources.sha256
if [ -n "${SYN_CHANNEL_FROM:-}" ]; then
  # An explicit channel build is taken as it is, for a top-level change that
  # leaves the channel alone. It is looked for once the top level is done.
  channel_pid=
elif [ -f "$(netlist kq_channel kq_channel)" ] && [ -f "$channel_stamp" ] &&
  [ "$(cat "$channel_stamp")" = "$stamp" ]; then
  echo "synth: kq_channel netlist matches the sources, kept"
  echo "$rtl" >"$base/kq_channel/rtl.sha256"
  channel_pid=
else
  (run_flow kq_channel kq_channel && echo "$stamp" >"$channel_stamp" &&
    echo "$rtl" >"$base/kq_channel/rtl.sha256") &
  channel_pid=$!
fi

python3 "$root/syn/netlist.py" shell "$root/rtl/channel/kq_channel.sv" "$base/kq_channel_shell.sv" ||
  exit 1
top_stamp=$base/kq_top/sources.sha256
if [ -f "$(netlist kq_top kq_top)" ] && [ -f "$top_stamp" ] &&
  [ "$(cat "$top_stamp")" = "$stamp" ]; then
  echo "synth: kq_top netlist matches the sources, kept"
  echo "$rtl" >"$base/kq_top/rtl.sha256"
  top_pid=
else
  (run_flow kq_top kq_top KQ_CHANNEL_SHELL="$base/kq_channel_shell.sv" &&
    echo "$stamp" >"$top_stamp" && echo "$rtl" >"$base/kq_top/rtl.sha256") &
  top_pid=$!
fi

failed=0
if [ -n "$top_pid" ]; then
  wait "$top_pid" || failed=1
fi
if [ -n "$channel_pid" ]; then
  wait "$channel_pid" || failed=1
fi
if [ $failed -ne 0 ]; then
  echo "FAIL synth: a synthesis step failed"
  exit 1
fi

if [ -n "${SYN_CHANNEL_FROM:-}" ]; then
  from=$(realpath -m "$SYN_CHANNEL_FROM")
  # The run time is written when the channel flow exits, so an empty file
  # means that the build is still going.
  if [ ! -f "$from/results/asap7/kq_channel/base/1_2_yosys.v" ] || [ ! -s "$from/time.txt" ]; then
    echo "FAIL synth: no finished channel build in $from"
    exit 1
  fi
  if [ "$from" != "$base/kq_channel" ]; then
    rm -rf "$base/kq_channel"
    cp -a "$from" "$base/kq_channel"
  fi
  echo "synth: kq_channel taken from $from, built from $(cat "$from/commit.txt" 2>/dev/null || echo 'an unrecorded commit')"
fi

mkdir -p "$base/linked"
python3 "$root/syn/netlist.py" link "$(netlist kq_top kq_top)" \
  "$(netlist kq_channel kq_channel)" "$base/linked/kq_top.v" || exit 1

run_sta linked "$base/linked/kq_top.v" kq_top

# =============================================================================
# Report
# =============================================================================

python3 "$root/scripts/syn_report.py" --timing "$base/linked/timing" \
  --stat "$(stat kq_top kq_top)" --channel-stat "$(stat kq_channel kq_channel)"
status=$?
echo "synth: wall time $(($(date +%s) - begin)) s"
exit $status
