#!/usr/bin/env bash
# Usage: dv/run_tests.sh [build folder]
set -u

root="${WAC_ROOT:-$(cd "$(dirname "$0")/.." && pwd)}"
export WAC_ROOT="$root"
build="$(mkdir -p "${1:-$root/build/tb}" && cd "${1:-$root/build/tb}" && pwd)"
tables="$build/tables"
list="$root/dv/tests/tests.list"
only="${ONLY:-}"  # optional space-separated test names
counters="${COUNTERS:-1}"  # 0 builds without the scoreboard's counter comparison
coverage="${COVERAGE:-1}"  # 0 builds without line and cover-point coverage
known="$root/dv/tests/known_failures.txt"
jobs="${JOBS:-$(nproc)}"
mkdir -p "$build/logs" "$build/coverage"
rm -f "$build/logs/"*.log "$build/coverage/"*.dat
selected="$build/selected.list"
grep -v '^\s*#' "$list" | grep -v '^\s*$' |
  awk -v only=" $only " 'only == "  " || index(only, " " $1 " ")' > "$selected"
if [ ! -s "$selected" ]; then
  echo "FAIL select: no test matches '$only'"
  echo "0 passed, 1 failed"
  exit 1
fi

# TABLES AND BUILD
# The block is sector 0. The two-sector tests run the model of sectors -1 and
# +1 with the tables written below the table folder.
if ! { python3 "$root/tools/wac_tables.py" --out "$tables" &&
       python3 "$root/tools/wac_tables.py" --out "$tables/sector_m1" --sector=-1 &&
       python3 "$root/tools/wac_tables.py" --out "$tables/sector_p1" --sector=1; } \
    > "$build/tables.log" 2>&1; then
  echo "FAIL tables: see $build/tables.log"
  echo "0 passed, 1 failed"
  exit 1
fi

# The scoreboard compares COUNT[0..23] at the end of every test.
defines=()
[ "$counters" = 0 ] || defines+=(+define+WAC_CHECK_COUNTERS)
echo "counter check: $([ "$counters" = 0 ] && echo off || echo on)"

# Every test writes its own coverage file, which make coverage merges.
cover=()
[ "$coverage" = 0 ] || cover+=(--coverage-line --coverage-user)

# Modules stay out of line and the C++ goes into a fixed number of groups,
# whatever the job count. Inlined, the whole design lands in the root class,
# and one group then needs more than 20 minutes of CPU time. The hot code is
# built at -O1 instead of the default -Os to save compile time.
build_flags=(-fno-inline --output-groups 12 -MAKEFLAGS "OPT_FAST=-O1")

if ! verilator --binary --timing --assert -j "$jobs" "${defines[@]}" "${cover[@]}" \
    --x-assign unique --x-initial unique --timescale 1ns/100fs -Wno-fatal -Wno-lint -Wno-style \
    "${build_flags[@]}" --top-module wac_tb_top -Mdir "$build/obj" -o wac_tb \
    -f "$root/rtl/wac.f" -f "$root/rtl/wac_macros.f" -f "$root/dv/tb/tb.f" \
    > "$build/build.log" 2>&1; then
  echo "FAIL build: see $build/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

# RUN
# The random initial state comes from the test's seed, so a rerun of one
# line of the list repeats the test exactly.
# Arguments after the seed are passed on, with @BUILD@ standing for the build folder.
run_one() {
  local name="$1" seed="$2"
  shift 2
  timeout 900 "$build/obj/wac_tb" +TEST="$name" +SEED="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 +verilator+coverage+file+"$build/coverage/$name.dat" \
    +TABLES="$tables" "${@//@BUILD@/$build}" > "$build/logs/$name.log" 2>&1
}
export -f run_one
export build tables

rm -f "$build/fit_dump.txt"
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$selected"

# FIT ACCURACY
# The dump of fit_accuracy is judged by the fit check script, whose verdict
# is one more result.
verdicts="$build/verdicts.list"
cp "$selected" "$verdicts"
if grep -q '^fit_accuracy\s' "$selected"; then
  echo "fit_check" >> "$verdicts"
  log="$build/logs/fit_check.log"
  if [ ! -f "$root/tools/wac_fit_check.py" ]; then
    echo "FAIL fit_check: tools/wac_fit_check.py not found" > "$log"
  else
    python3 "$root/tools/wac_fit_check.py" "$build/fit_dump.txt" --min-tracks 1000 > "$log" 2>&1
  fi
  verdict="$(grep -m1 -E '^(PASS|FAIL)' "$log")"
  case "$verdict" in
    PASS*) echo "PASS fit_check" >> "$log" ;;
    FAIL*) reason="${verdict#FAIL}"; reason="${reason# fit_check:}"
           echo "FAIL fit_check: ${reason# }" >> "$log" ;;
    *) echo "FAIL fit_check: no PASS or FAIL line from the fit check" >> "$log" ;;
  esac
fi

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
done < "$verdicts"

# Known failures are listed in dv/tests/known_failures.txt with their reason.
# They are reported above and counted here, but do not fail the run.
echo "known failures: $((failed - unexpected))"
echo "$passed passed, $unexpected failed"
[ "$unexpected" -eq 0 ]
