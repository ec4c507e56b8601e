#!/usr/bin/env bash
# Usage: dv/run_tests.sh [build folder]
set -u

root="${WAC_ROOT:-$(cd "$(dirname "$0")/.." && pwd)}"
export WAC_ROOT="$root"
build="$(mkdir -p "${1:-$root/build/tb}" && cd "${1:-$root/build/tb}" && pwd)"
tables="$root/build/tables"
list="$root/dv/tests/tests.list"
only="${ONLY:-}"  # optional space-separated test names
known="$root/dv/tests/known_failures.txt"
jobs="${JOBS:-8}"
mkdir -p "$build/logs"
rm -f "$build/logs/"*.log
selected="$build/selected.list"
grep -v '^\s*#' "$list" | grep -v '^\s*$' |
  awk -v only=" $only " 'only == "  " || index(only, " " $1 " ")' > "$selected"
if [ ! -s "$selected" ]; then
  echo "FAIL select: no test matches '$only'"
  echo "0 passed, 1 failed"
  exit 1
fi

# TABLES AND BUILD
if ! python3 "$root/tools/wac_tables.py" --out "$tables" > "$build/tables.log" 2>&1; then
  echo "FAIL tables: see $build/tables.log"
  echo "0 passed, 1 failed"
  exit 1
fi

if ! verilator --binary --timing --assert -j "$jobs" \
    --x-assign unique --x-initial unique --timescale 1ns/100fs -Wno-fatal -Wno-lint -Wno-style \
    --top-module wac_tb_top -Mdir "$build/obj" -o wac_tb \
    -f "$root/rtl/wac.f" -f "$root/rtl/wac_macros.f" -f "$root/dv/tb/tb.f" \
    > "$build/build.log" 2>&1; then
  echo "FAIL build: see $build/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

# RUN
# The random initial state comes from the test's seed, so a rerun of one
# line of the list repeats the test exactly.
run_one() {
  local name="$1" seed="$2"
  shift 2
  timeout 900 "$build/obj/wac_tb" +TEST="$name" +SEED="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 +TABLES="$tables" "$@" > "$build/logs/$name.log" 2>&1
}
export -f run_one
export build tables

xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$selected"

# REPORT
passed=0
failed=0
unexpected=0
while read -r name seed rest; do
  log="$build/logs/$name.log"
  if grep -q "^PASS $name\$" "$log" 2>/dev/null; then
    echo "PASS $name"
    passed=$((passed + 1))
    continue
  fi
  reason="$(grep -m1 "^FAIL $name" "$log" 2>/dev/null | sed "s/^FAIL $name: //")"
  [ -z "$reason" ] && reason="no verdict: $(grep -m1 '%Error' "$log" 2>/dev/null)"
  failed=$((failed + 1))
  if [ -f "$known" ] && grep -qE "^$name(\s|$)" "$known"; then
    echo "FAIL $name: $reason (known failure)"
  else
    echo "FAIL $name: $reason"
    unexpected=$((unexpected + 1))
  fi
done < "$selected"

# Known failures are listed in dv/tests/known_failures.txt with their reason.
# They are reported above and counted here, but do not fail the run.
echo "known failures: $((failed - unexpected))"
echo "$passed passed, $unexpected failed"
[ "$unexpected" -eq 0 ]
