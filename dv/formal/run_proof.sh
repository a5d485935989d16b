#!/usr/bin/env bash
# Run one SymbiYosys proof and keep its verdict: run_proof.sh NAME
set -u
name=$1
build=${BUILD:-build}
mkdir -p "$build/formal"
build=$(cd "$build" && pwd)
work=$build/formal/$name
result=$build/formal/$name.result
limit=${FORMAL_TIMEOUT:-1560}
rm -f "$result"

# Read the proof kind and depth from the task
sby_file=dv/formal/$name.sby
if [ ! -f "$sby_file" ]; then
  echo "[formal] $name: FAIL (no $sby_file)"
  echo "FAIL 0 missing" >"$result"
  exit 0
fi
mode=$(awk '$1 == "mode" {print $2; exit}' "$sby_file")
depth=$(awk '$1 == "depth" {print $2; exit}' "$sby_file")
engine=$(awk '/^\[engines\]/ {getline; print; exit}' "$sby_file")
case $mode in
  prove) kind=induction ;;
  bmc) kind="bounded, depth $depth" ;;
  *) kind=$mode ;;
esac

# Fail when a tool is missing, never skip
for tool in sby yosys yosys-smtbmc yosys-abc; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "[formal] $name: FAIL (missing tool $tool)"
    echo "FAIL 0 $kind" >"$result"
    exit 0
  fi
done

# Run the task from dv/formal, where its file list is rooted
echo "[formal] $name: running ($kind, $engine)"
start=$(date +%s)
(cd dv/formal && TMPDIR=/tmp timeout --kill-after=30 "$limit" sby -f -d "$work" "$name.sby") >"$work.log" 2>&1
rc=$?
took=$(($(date +%s) - start))

# Only a finished PASS proves; a time-out, an undecided step or a crash fails
if [ $rc -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$work.log"; then
  echo "[formal] $name: proved in $took s ($kind)"
  echo "PASS $took $kind" >"$result"
else
  status=$(grep -oE "DONE \([A-Z]+, rc=[0-9]+\)" "$work.log" | tail -n 1)
  [ $rc -eq 124 ] && status="time-out after $limit s"
  echo "[formal] $name: FAIL in $took s (${status:-exit $rc}, see $work.log)"
  grep -E "summary:.*(failed|returned)|ERROR" "$work.log" | tail -n 8 | sed "s/^/[formal] $name: /"
  echo "FAIL $took $kind" >"$result"
fi
exit 0
