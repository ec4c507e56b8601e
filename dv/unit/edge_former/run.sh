#!/usr/bin/env bash
# Builds the edge-former testbench and runs every test of tests.txt.
set -uo pipefail
here="$(cd "$(dirname "$0")" && pwd)"
export WAC_ROOT="${WAC_ROOT:-$(cd "$here/../../.." && pwd)}"
build="${1:-$WAC_ROOT/build/unit/edge_former}"
mkdir -p "$build/coverage"
rm -f "$build/coverage/"*.dat
cover=()
[[ "${COVERAGE:-1}" == 0 ]] || cover=(--coverage-line --coverage-user)

# The tests run for seconds, so the C++ is not optimized. The group count is
# fixed because it otherwise follows the job count, and the mutant copies,
# which build with one job, would then miss the objects of make test in ccache.
build_flags=(--output-groups 4 -MAKEFLAGS "OPT_FAST=-O0")

if ! verilator --binary --timing --assert "${cover[@]}" --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style -j "${JOBS:-4}" "${build_flags[@]}" --top-module tb_edge_former -Mdir "$build/obj" \
    -o tb_edge_former -f "$here/edge_former.f" >"$build/build.log" 2>&1; then
  echo "FAIL edge_former_build: Verilator build failed (see $build/build.log)"
  exit 1
fi

status=0
while read -r name seed; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  log="$build/$name.log"
  timeout 600 "$build/obj/tb_edge_former" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +verilator+coverage+file+"$build/coverage/$name.dat" \
    +TEST="$name" +SEED="$seed" >"$log" 2>&1
  result="$(grep -E "^(PASS|FAIL) edge_former_$name" "$log" | tail -n 1)"
  if [[ -z "$result" ]]; then
    result="FAIL edge_former_$name: no result (see $log)"
  elif grep -qE '^%(Error|Warning)|Assertion failed' "$log" && [[ "$result" == PASS* ]]; then
    result="FAIL edge_former_$name: assertion or simulator error (see $log)"
  fi
  echo "$result"
  [[ "$result" == PASS* ]] || status=1
done <"$here/tests.txt"
exit $status
