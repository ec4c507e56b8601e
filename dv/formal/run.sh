#!/usr/bin/env bash
# Usage: dv/formal/run.sh [build folder]
set -uo pipefail
root="$(cd "${WAC_ROOT:-$(dirname "$0")/../..}" && pwd)"
mkdir -p "${1:-$root/build/formal}"
build="$(cd "${1:-$root/build/formal}" && pwd)"

if ! command -v sby >/dev/null; then
  echo "FAIL formal: sby not found"
  exit 1
fi

# FORMAL_DIR picks another folder of proofs, such as dv/formal/long
proofs="$(cd "${FORMAL_DIR:-$root/dv/formal}" && pwd)"
status=0
found=0
for proof in "$proofs"/*.sby; do
  [ -e "$proof" ] || continue
  found=1
  name="$(basename "${proof%.sby}")"
  mode="$(awk '$1 == "mode" { print $2; exit }' "$proof")"
  depth="$(awk '$1 == "depth" { print $2; exit }' "$proof")"
  start=$(date +%s)
  # sby resolves the [files] paths from the folder it runs in
  (cd "$proofs" && timeout 900 sby -f -d "$build/$name" "$name.sby") > "$build/$name.log" 2>&1
  seconds=$(( $(date +%s) - start ))
  if grep -q "DONE (PASS, rc=0)" "$build/$name.log"; then
    result=PASS
  else
    result="FAIL: $(grep -m1 -oE 'DONE \([A-Z]+, rc=[0-9]+\)|ERROR.*' "$build/$name.log" || echo 'no verdict') (see $build/$name.log)"
    status=1
  fi
  printf '%-16s %-6s depth %-3s %5d s  %s\n' "$name" "${mode:-?}" "${depth:-?}" "$seconds" "$result"
done

if [ "$found" = 0 ]; then
  echo "FAIL formal: no proof in $proofs"
  exit 1
fi
exit $status
