#!/usr/bin/env bash
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
export WAC_ROOT="${WAC_ROOT:-$root}"
build="$root/build/rphi"
if [[ $# -gt 0 && $1 != +* ]]; then
  build="$1"
  shift
fi
mkdir -p "$build/coverage"
rm -f "$build/coverage/"*.dat
cover=()
[[ "${COVERAGE:-1}" == 0 ]] || cover=(--coverage-line --coverage-user)

verilator --binary --timing --assert "${cover[@]}" --x-assign unique --x-initial unique \
  -O2 -j 4 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0" -Wno-fatal -Wno-lint -Wno-style \
  --unroll-count 4 --top-module tb_rphi -Mdir "$build/obj" -f "$here/rphi.f" \
  > "$build/build.log" 2>&1 || { cat "$build/build.log"; echo "FAIL rphi_build"; exit 1; }

status=0
"$build/obj/Vtb_rphi" +verilator+rand+reset+2 +verilator+seed+7 \
  +verilator+coverage+file+"$build/coverage/rphi.dat" "$@" 2>&1 | tee "$build/sim.log" || status=1
grep -q "^rphi: all tests passed" "$build/sim.log" || status=1
if ! grep -q "^rphi: " "$build/sim.log"; then
  echo "FAIL rphi: no result (see $build/sim.log)"
  status=1
fi
if grep -q "^FAIL" "$build/sim.log"; then status=1; fi
exit "$status"
