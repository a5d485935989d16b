#!/usr/bin/env bash
# Run syn/tmr_keep_check.ys: fails unless the three copies of ak_tmr_reg
# (3*WIDTH flip-flops) survive Yosys synthesis, flat and hierarchical, and
# the copies of the reset synchronizer's last stage survive it too.
set -u
build=${BUILD:-build}/syn
mkdir -p "$build"
log=$build/tmr_keep_check.log
echo "[syn] tmr-keep-check: yosys syn/tmr_keep_check.ys"
if ! yosys -q -l "$log" -s syn/tmr_keep_check.ys >/dev/null 2>&1; then
  grep -iE 'error|assert' "$log" | head -20
  echo "[syn] tmr-keep-check: FAIL (see $log)"
  exit 1
fi
echo "[syn] tmr-keep-check: 3 TMR copies and 4 reset copies kept"
