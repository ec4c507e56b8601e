#!/usr/bin/env bash
# Runs every unit testbench (dv/unit/<unit>/run.sh) and sums their results.
set -uo pipefail
build="$(mkdir -p "${1:-build/unit}" && cd "${1:-build/unit}" && pwd)"
root="$(cd "$(dirname "$0")/../.." && pwd)"

# The testbenches are built from the repository root with relative source
# paths, as the mutant copies build them, so that both hit the same ccache
# entries.
cd "$root"
export WAC_ROOT=.
passed=0
failed=0
known=0
shopt -s nullglob
runners=("$root"/dv/unit/*/run.sh)
if ((${#runners[@]} == 0)); then
  echo "no unit testbench found" >&2
  exit 1
fi
for runner in "${runners[@]}"; do
  unit="$(basename "$(dirname "$runner")")"
  log="$build/$unit.log"
  if ! bash "$runner" "$build/$unit" >"$log" 2>&1; then
    echo "FAIL unit_$unit: runner exited non-zero (see $log)"
    failed=$((failed + 1))
  fi
  grep -E '^(PASS|FAIL) ' "$log"
  passed=$((passed + $(grep -c '^PASS ' "$log")))
  failed=$((failed + $(grep '^FAIL ' "$log" | grep -vc '(known failure)$')))
  known=$((known + $(grep -c '^FAIL .*(known failure)$' "$log")))
done
echo "known failures: $known"
echo "$passed passed, $failed failed"
((failed == 0 && passed > 0))
