#!/usr/bin/env bash
# Lay out one unit on ASAP7 with the OpenROAD flow, then check its reports
set -u -o pipefail
top=${1:?usage: pnr.sh UNIT}
work=$(realpath -m "${BUILD:-build}")/pnr/$top
cores=${NUM_CORES:-4}
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
flow=(make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk"
      DESIGN_NAME="$top" WORK_HOME="$work" NUM_CORES="$cores" SYNTH_HIERARCHICAL=0
      $(syn/pnr_units.sh "$top"))
mkdir -p "$work"
log=$work/flow.log
report=$work/$top.pnr.rpt

# Run every stage to the final report
echo "[pnr] $top: OpenROAD flow to the final report, log $log"
if ! TMPDIR=/tmp "${flow[@]}" finish >"$log" 2>&1; then
  grep -iE 'error' "$log" | tail -20
  echo "[pnr] $top: FAIL (flow)"
  exit 1
fi

# Report cells, slack per corner and routing
echo "[pnr] $top: layout report $report"
if ! "${flow[@]}" run RUN_SCRIPT="$PWD/syn/pnr_report.tcl" RUN_LOG_NAME_STEM=ak_pnr_report >"$report.log" 2>&1; then
  grep -iE 'error' "$report.log" | tail -20
  echo "[pnr] $top: FAIL (report)"
  exit 1
fi
sed -n '/^== Cells/,/^== End/p' "$report.log" >"$report"

# Check the report and the router's violation count
if syn/pnr_check.py "$report" "$work/logs/asap7/$top/base/5_2_route.log"; then
  echo "[pnr] $top: pass"
else
  echo "[pnr] $top: FAIL"
  exit 1
fi
