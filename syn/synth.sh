#!/usr/bin/env bash
# Synthesize one top on ASAP7 with the OpenROAD flow and time the netlist
set -u -o pipefail
top=${1:-ak_pdc}
work=$(realpath -m "${BUILD:-build}")/synth
cores=${NUM_CORES:-3}
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
settings=()
[ -n "${SYNTH_PARAMS:-}" ] && settings=("VERILOG_TOP_PARAMS=$SYNTH_PARAMS")
if ! stamp=$(syn/stamp.sh "$top" "${settings[@]}"); then
  echo "[synth] $top: FAIL (no stamp)"
  exit 1
fi
flow=(make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk"
      DESIGN_NAME="$top" WORK_HOME="$work" NUM_CORES="$cores" "${settings[@]}")
results=$work/results/asap7/$top/base
log=$work/$top.synth.log
report=$work/$top.timing.rpt

# Start from clean folders when the tree differs from the netlist's stamp
if [ "$(cat "$results/ak_stamp" 2>/dev/null)" != "$stamp" ]; then
  echo "[synth] $top: stamp $stamp${SYNTH_PARAMS:+, parameters $SYNTH_PARAMS}, starting from clean folders"
  rm -rf "$work"/{results,logs,objects,reports}/asap7/"$top"
fi
mkdir -p "$results"

# Synthesize
echo "[synth] $top: yosys through the OpenROAD flow, log $log"
if ! TMPDIR=/tmp "${flow[@]}" synth >"$log" 2>&1; then
  grep -iE 'error' "$log" | head -20
  echo "[synth] $top: FAIL (synthesis)"
  exit 1
fi
echo "$stamp" >"$results/ak_stamp"

# Time the netlist at the slow corner
echo "[synth] $top: static timing of the netlist, report $report"
if ! "${flow[@]}" run RUN_SCRIPT="$PWD/syn/report.tcl" RUN_LOG_NAME_STEM=ak_report >"$report.log" 2>&1; then
  grep -iE 'error' "$report.log" | head -20
  echo "[synth] $top: FAIL (timing)"
  exit 1
fi
sed -n '/^== Cells/,$p' "$report.log" >"$report"

# Print the report, failing on a missing section
for section in "Cells" "Setup slack" "Worst paths" "Input port paths" "Output port paths" \
    "Port to port paths" "Recovery and removal"; do
  if ! grep -q "^== $section" "$report"; then
    echo "[synth] $top: FAIL (no section $section in $report)"
    exit 1
  fi
done
cat "$report"
echo "[synth] $top: done, stamp $stamp"
