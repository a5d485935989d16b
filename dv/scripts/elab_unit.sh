#!/usr/bin/env bash
# Elaborate one unit in Yosys and reject latches, loops, undriven and multiply driven nets
set -u
unit=$1 list=$2
build=${BUILD:-build}/elab
mkdir -p "$build"
log=$build/$unit.log

echo "[elab] $unit: yosys read_slang"
if ! yosys -q -l "$log" -p "
    read_slang -Irtl/include -f $list --top $unit
    hierarchy -check -top $unit
    proc
    flatten
    opt_clean
    select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
    select -assert-none a:init
    check -assert -noinit
  " >/dev/null 2>&1; then
  grep -iE 'error|warning|assert|problem' "$log" | head -40
  echo "[elab] $unit: FAIL (see $log)"
  exit 1
fi
echo "[elab] $unit: clean"
