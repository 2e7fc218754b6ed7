#!/usr/bin/env bash
# =============================================================================
# lint.sh : Verilator and slang lint of the simulation build
# =============================================================================

set -uo pipefail

top=${TOP:-kq_top}
sim_list=${SIM_F:-rtl/kq_sim.f}
sva_list=${SVA_F:-dv/kq_sva.f}
failed=0

check() {
  local name=$1
  shift
  if "$@"; then
    echo "PASS lint $name"
  else
    echo "FAIL lint $name"
    failed=1
  fi
}

for list in "$sim_list" "$sva_list"; do
  if [ ! -f "$list" ]; then
    echo "FAIL lint: file list $list is missing"
    exit 1
  fi
done

for tool in verilator slang; do
  if ! command -v "$tool" >/dev/null; then
    echo "FAIL lint: $tool is not on PATH"
    exit 1
  fi
done

check verilator verilator --quiet --lint-only -Wall --top-module "$top" rtl/kq_waivers.vlt -f "$sim_list" -f "$sva_list"

# The driver warnings are enabled because Yosys turns an undriven variable into
# a constant and elaboration cannot see it.
check slang slang --quiet --top "$top" -Werror \
  -Wunassigned-variable -Wundriven-net -Wundriven-port -f "$sim_list" -f "$sva_list"

exit $failed
