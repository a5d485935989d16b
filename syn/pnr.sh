#!/usr/bin/env bash
# Lay out one unit on ASAP7 with the OpenROAD flow, then check its reports
set -u -o pipefail
top=${1:?usage: pnr.sh UNIT}
work=$(realpath -m "${BUILD:-build}")/pnr/$top
cores=${NUM_CORES:-4}
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
mapfile -t settings < <(syn/pnr_units.sh "$top")
if ! stamp=$(syn/stamp.sh "$top" "${settings[@]}"); then
  echo "[pnr] $top: FAIL (no stamp)"
  exit 1
fi
flow=(make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk"
      DESIGN_NAME="$top" WORK_HOME="$work" NUM_CORES="$cores" SYNTH_HIERARCHICAL=0
      SKIP_CTS_REPAIR_TIMING=1 POST_CTS_TCL="$PWD/syn/cts_latency.tcl" "${settings[@]}")
export AK_REFERENCE_FILE=$work/clock_reference AK_STAMP=$stamp
log=$work/flow.log
report=$work/$top.pnr.rpt

# Start from a clean folder when the tree differs from the folder's stamp
if [ "$(cat "$work/stamp" 2>/dev/null)" != "$stamp" ]; then
  echo "[pnr] $top: stamp $stamp, starting from a clean folder"
  rm -rf "$work"
  mkdir -p "$work"
  git describe --always --dirty >"$work/commit" 2>/dev/null || echo unknown >"$work/commit"
  echo "$stamp" >"$work/stamp"
else
  echo "[pnr] $top: stamp $stamp, resuming the folder's run"
fi
export AK_COMMIT=$(cat "$work/commit")

# Run every stage to the final report
echo "[pnr] $top: OpenROAD flow to the final report, ${settings[*]}, log $log"
start=$SECONDS
if ! TMPDIR=/tmp "${flow[@]}" finish >>"$log" 2>&1; then
  grep -iE 'error' "$log" | tail -20
  echo "[pnr] $top: FAIL (flow, $((SECONDS - start)) s)"
  exit 1
fi
echo "[pnr] $top: flow done in $((SECONDS - start)) s, port delays relative to $(cat "$AK_REFERENCE_FILE" 2>/dev/null)"

# Report cells, slack per corner and routing
echo "[pnr] $top: layout report $report"
if ! "${flow[@]}" run RUN_SCRIPT="$PWD/syn/pnr_report.tcl" RUN_LOG_NAME_STEM=ak_pnr_report >"$report.log" 2>&1; then
  grep -iE 'error' "$report.log" | tail -20
  echo "[pnr] $top: FAIL (report)"
  exit 1
fi
sed -n '/^== Stamp/,/^== End/p' "$report.log" >"$report"

# Check the report, its stamp and the router's violation count
if syn/pnr_check.py "$report" "$work/logs/asap7/$top/base/5_2_route.log" "$stamp"; then
  echo "[pnr] $top: pass"
else
  echo "[pnr] $top: FAIL"
  exit 1
fi
