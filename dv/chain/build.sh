#!/usr/bin/env bash
# =============================================================================
# build.sh : build the chain testbench when out of date
# =============================================================================

set -uo pipefail

out=${KQ_CHAIN_OUT:-build/chain}
sim_list=rtl/kq_sim.f
sva_list=dv/kq_sva.f
root=$(pwd)

bench=(dv/chain/kq_link_wire.cpp dv/chain/kq_chain.cpp dv/chain/kq_chain_tests.cpp
  dv/harness/kq_regmap.cpp dv/model/kq_isa.cpp)
headers=(dv/chain/*.h dv/harness/kq_regmap.h dv/model/kq_isa.h sw/kq_regs.h)
wrapper=dv/chain/kq_chain_top.sv

fail() {
  echo "FAIL chain build: $1"
  # Status 3 tells the test runner that nothing was built.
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

for list in "$sim_list" "$sva_list"; do
  [ -f "$list" ] || fail "file list $list is missing"
done
command -v verilator >/dev/null || fail "verilator is not on PATH"

mkdir -p "$out"
out=$(cd "$out" && pwd)
exec 9>"$out/.lock"
flock 9

# Three chips make a large model, so the build uses two jobs and -O1.
flags=(--cc --exe --build -O2 --assert --x-assign unique --x-initial unique
  -Wno-fatal -Wno-lint -Wno-style --top-module kq_chain_top
  -CFLAGS "-std=c++17 -I$root/dv/chain -I$root/dv/model -I$root/dv/harness -I$root/sw"
  -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1"
  --Mdir "$out/obj" -o "$out/kq_chain" -j "${KQ_CHAIN_JOBS:-4}")

sources=$(
  {
    list_sources "$sim_list"
    list_sources "$sva_list"
    printf '%s\n' "$wrapper" "${bench[@]}" "${headers[@]}"
  } | sort -u
)
for file in $sources; do
  [ -f "$file" ] || fail "source $file is missing"
done

# The stamp leaves out the clone's own path, so a build made from identical
# sources in another clone can be reused.
stamp=$(
  {
    verilator --version
    echo "${flags[*]//$root/.}"
    # shellcheck disable=SC2086
    sha1sum $sources
  } | sha1sum | cut -d' ' -f1
)
if [ -x "$out/kq_chain" ] && [ "$(cat "$out/stamp" 2>/dev/null)" = "$stamp" ]; then
  exit 0
fi

# The make file of Verilator does not follow the testbench headers, so the
# testbench objects are always rebuilt to avoid linking stale ones.
rm -f "$out/stamp" "$out/kq_chain" "$out"/obj/kq_*.o
echo "building $out/kq_chain"
cpp=()
for file in "${bench[@]}"; do
  cpp+=("$root/$file")
done
if ! verilator "${flags[@]}" -f "$sim_list" -f "$sva_list" "$wrapper" "${cpp[@]}" >"$out/build.log" 2>&1; then
  grep -E '%Error|error:' "$out/build.log" | head -n 40
  tail -n 20 "$out/build.log"
  fail "verilator"
fi
echo "$stamp" >"$out/stamp"
