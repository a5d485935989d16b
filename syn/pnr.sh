#!/usr/bin/env bash
# Lay out one unit on ASAP7 with the OpenROAD flow, then check its reports
set -u -o pipefail
top=${1:?usage: pnr.sh UNIT}
work=$(realpath -m "${BUILD:-build}")/pnr/$top
cores=${NUM_CORES:-4}
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
flow=(make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk"
      DESIGN_NAME="$top" WORK_HOME="$work" NUM_CORES="$cores" SYNTH_HIERARCHICAL=0)
mkdir -p "$work"
log=$work/flow.log

# Run every stage to the final report
echo "[pnr] $top: OpenROAD flow to the final report, log $log"
if ! TMPDIR=/tmp "${flow[@]}" finish >"$log" 2>&1; then
  grep -iE 'error' "$log" | tail -20
  echo "[pnr] $top: FAIL (flow)"
  exit 1
fi
echo "[pnr] $top: flow done"
