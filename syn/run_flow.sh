#!/usr/bin/env bash
# Runs the OpenROAD flow on wac_top up to the given stage and prints the area per unit and per macro.
set -euo pipefail
stage="${1:-synth}"
work="${2:-build/flow}"
root="$(cd "$(dirname "$0")/.." && pwd)"
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
mkdir -p "$work"
work="$(cd "$work" && pwd)"
export WAC_ROOT="$root" TMPDIR=/tmp
make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" \
  NUM_CORES="$(nproc)" "$stage"
python3 "$root/syn/area_report.py" "$work"
