#!/usr/bin/env bash
# Runs the OpenROAD flow up to the given stage, then reports area and synthesized slack, or slack per corner after layout.
set -euo pipefail
stage="${1:-synth}"
work="${2:-build/flow}"
root="$(cd "$(dirname "$0")/.." && pwd)"
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
mkdir -p "$work"
work="$(cd "$work" && pwd)"
export WAC_ROOT="$root" TMPDIR=/tmp DESIGN_NAME="${DESIGN_NAME:-wac_top}"
flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work"
  NUM_CORES="${NUM_CORES:-4}")
rm -f "$work/reports/asap7/$DESIGN_NAME/base/7_corners.rpt"

# The Verilog reader of OpenROAD stops on the parameters of a black box, so
# the stage netlist ends at the netlist of Yosys and reports its area alone.
if [ "$stage" = netlist ]; then
  "${flow[@]}" "$work/results/asap7/$DESIGN_NAME/base/1_2_yosys.v"
  python3 "$root/syn/area_report.py" "$work" "$DESIGN_NAME"
  exit
fi
"${flow[@]}" "$stage"

if [ "$stage" = synth ]; then
  python3 "$root/syn/area_report.py" "$work" "$DESIGN_NAME"
  WORK="$work" sta -no_splash -exit "$root/syn/sta_synth.tcl" 2>&1 | tee "$work/sta_synth.log" |
    grep -v '^Warning'
else
  "${flow[@]}" run RUN_SCRIPT="$root/syn/sta_corners.tcl" RUN_LOG_NAME_STEM=7_corners
fi
