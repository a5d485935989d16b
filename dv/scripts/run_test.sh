#!/usr/bin/env bash
# Build and run one Verilator test
set -u
name=$1 top=$2 files=$3 args=$4 key=$5
build=${BUILD:-build}
dir=$build/tests/$name
results=$build/results
mkdir -p "$dir" "$results"

# Build the model once for every test that shares its top and files (key from the Makefile)
obj=$build/objs/$key
echo "[test] $name: model $top ($key)"
dv/scripts/build_model.sh "$key" "$top" "$files"
if [ ! -x "$obj/V$top" ]; then
  echo "[test] $name: FAIL (build error, see $obj.build.log)"
  echo BUILD_ERROR >"$results/$name.result"
  exit 0
fi

# Write the test's own coverage file, never one left from an earlier run
rm -f "$dir/coverage.dat" "$dir/exit_code"
cover_args=
if [ "${COVERAGE:-1}" = 1 ]; then
  cover_args="+verilator+coverage+file+$dir/coverage.dat"
fi

# Run it from random initial state, and keep its processor time with the reference model's
echo "[test] $name: running"
start=$(date +%s)
(
  "$obj/V$top" +verilator+rand+reset+2 +verilator+seed+1 $cover_args $args >"$dir/run.log" 2>&1
  status=$?
  times >"$dir/run.cpu"
  exit $status
)
rc=$?
took=$(($(date +%s) - start))
cpu=$(awk 'END { for (i = 1; i <= 2; i++) { split($i, part, /[ms]/); total += part[1] * 60 + part[2] }
                 printf "%d", total }' "$dir/run.cpu")
echo "$rc" >"$dir/exit_code"
if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$dir/run.log" && ! grep -qE '^(TEST FAILED|%Error|%Fatal)' "$dir/run.log"; then
  echo "[test] $name: PASS in $took s, CPU $cpu s"
  echo PASS >"$results/$name.result"
else
  echo "[test] $name: FAIL in $took s, CPU $cpu s (exit $rc, see $dir/run.log)"
  tail -n 15 "$dir/run.log" | sed "s/^/[test] $name: /"
  echo FAIL >"$results/$name.result"
fi
exit 0
