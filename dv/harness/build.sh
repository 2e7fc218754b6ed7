#!/usr/bin/env bash
# =============================================================================
# build.sh : build the top-level testbench when out of date
# =============================================================================

set -uo pipefail

out=${KQ_HARNESS_OUT:-build/harness}
sim_list=rtl/kq_sim.f
sva_list=dv/kq_sva.f
root=$(pwd)

model=(dv/model/kq_isa.cpp dv/model/kq_dsp.cpp dv/model/kq_model.cpp dv/model/kq_model_host.cpp
  dv/model/kq_model_readout.cpp dv/model/kq_model_rdo.cpp dv/model/kq_model_cond.cpp
  dv/model/kq_model_stats.cpp dv/model/kq_model_capture.cpp dv/model/kq_model_link.cpp)
bench=(dv/harness/kq_bench.cpp dv/harness/kq_axi.cpp dv/harness/kq_loader.cpp
  dv/harness/kq_script.cpp dv/harness/kq_random.cpp dv/harness/kq_latency.cpp
  dv/harness/kq_cover.cpp dv/harness/kq_harness.cpp dv/harness/kq_axi_slave.cpp
  dv/harness/kq_regmap.cpp dv/harness/kq_link_peer.cpp dv/harness/kq_random_link.cpp)
headers=(dv/model/*.h dv/harness/*.h sw/kq_regs.h)

fail() {
  echo "FAIL harness build: $1"
  # Status 3 tells the test and mutant runners that nothing was built.
  exit 3
}

# Files named by a Verilator file list, following -f and +incdir+
list_sources() {
  local list=$1
  echo "$list"
  local words
  read -ra words <<<"$(sed -e 's@//.*@@' "$list" | tr '\n' ' ')"
  local index=0
  while [ $index -lt ${#words[@]} ]; do
    local word=${words[$index]}
    case $word in
      -f | -F)
        index=$((index + 1))
        list_sources "${words[$index]}"
        ;;
      +incdir+*)
        local folder
        for folder in $(echo "${word#+incdir+}" | tr '+' ' '); do
          find "$folder" -maxdepth 1 -type f \( -name '*.sv' -o -name '*.svh' -o -name '*.vh' \)
        done
        ;;
      -* | +*) ;;
      *) echo "$word" ;;
    esac
    index=$((index + 1))
  done
}

mkdir -p "$out"
out=$(cd "$out" && pwd)
exec 9>"$out/.lock"
flock 9

# ===========================================================================
# Loopback build, model in place of the RTL
# ===========================================================================

if [ "${1:-}" = "--loopback" ]; then
  command -v g++ >/dev/null || fail "g++ is not on PATH"
  if ! g++ -std=c++17 -O2 -Idv/model -Idv/harness -Isw "${model[@]}" "${bench[@]}" \
    dv/harness/kq_dut_loopback.cpp -o "$out/kq_harness_loopback" >"$out/loopback.log" 2>&1; then
    tail -n 40 "$out/loopback.log"
    fail "loopback compile"
  fi
  exit 0
fi

# ===========================================================================
# Verilator build
# ===========================================================================

for list in "$sim_list" "$sva_list"; do
  [ -f "$list" ] || fail "file list $list is missing"
done
command -v verilator >/dev/null || fail "verilator is not on PATH"

# The generated C++ is compiled at -O1, which halves the build time of the
# default -Os and costs less in run time than a CI run saves.
flags=(--cc --exe --build -O2 --assert --x-assign unique --x-initial unique
  -Wno-fatal -Wno-lint -Wno-style --top-module kq_top
  -CFLAGS "-std=c++17 -I$root/dv/model -I$root/dv/harness -I$root/sw"
  -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1"
  --Mdir "$out/obj" -o "$out/kq_harness" -j "$(nproc)")
if [ -n "${KQ_COVERAGE_DIR:-}" ]; then
  flags+=(--coverage-line --coverage-user)
fi
# Until the top has the chip link ports, the bench leaves them unconnected
# and fails every test that drives them.
if grep -q 'link_up_tx_o' rtl/top/kq_top.sv; then
  flags+=(-CFLAGS -DKQ_LINK_PORTS)
fi

sources=$(
  {
    list_sources "$sim_list"
    list_sources "$sva_list"
    printf '%s\n' "${model[@]}" "${bench[@]}" dv/harness/kq_dut_verilator.cpp "${headers[@]}"
  } | sort -u
)
for file in $sources; do
  [ -f "$file" ] || fail "source $file is missing"
done

# The stamp covers the tool, the flags and every source, so an edited or
# mutated file forces a new build.
stamp=$(
  {
    verilator --version
    echo "${flags[*]}"
    # shellcheck disable=SC2086
    sha1sum $sources
  } | sha1sum | cut -d' ' -f1
)
if [ -x "$out/kq_harness" ] && [ "$(cat "$out/stamp" 2>/dev/null)" = "$stamp" ]; then
  exit 0
fi

# The make file of Verilator does not follow the testbench headers, so the
# testbench objects are always rebuilt to avoid linking stale ones.
rm -f "$out/stamp" "$out/kq_harness" "$out"/obj/kq_*.o
echo "building $out/kq_harness"
cpp=()
for file in "${model[@]}" "${bench[@]}" dv/harness/kq_dut_verilator.cpp; do
  cpp+=("$root/$file")
done
if ! verilator "${flags[@]}" -f "$sim_list" -f "$sva_list" "${cpp[@]}" >"$out/build.log" 2>&1; then
  grep -E '%Error|error:' "$out/build.log" | head -n 40
  tail -n 20 "$out/build.log"
  fail "verilator"
fi
echo "$stamp" >"$out/stamp"
