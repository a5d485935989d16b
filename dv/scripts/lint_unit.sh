#!/usr/bin/env bash
# Lint one shipped file list with Verilator -Wall and slang
set -u
unit=$1 list=$2
build=${BUILD:-build}/lint
mkdir -p "$build"
status=0

echo "[lint] $unit: verilator -Wall"
if ! verilator --lint-only -Wall -Irtl/include rtl/lint_waivers.vlt -f "$list" --top-module "$unit" \
     >"$build/$unit.verilator.log" 2>&1; then
  cat "$build/$unit.verilator.log"
  status=1
fi

echo "[lint] $unit: slang"
if ! slang --quiet -Irtl/include -f "$list" --top "$unit" >"$build/$unit.slang.log" 2>&1 \
   || grep -q 'warning' "$build/$unit.slang.log"; then
  cat "$build/$unit.slang.log"
  status=1
fi

[ $status -eq 0 ] && echo "[lint] $unit: clean" || echo "[lint] $unit: FAIL"
exit $status
