#!/usr/bin/env bash
# Check the Murphi protocol models
set -u
build=${BUILD:-build-model}
limit=300

# Check tools
if [ $# -eq 0 ]; then
  echo "[model] FAIL: no models given"
  exit 1
fi
for tool in rumur cc timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "[model] FAIL: $tool not found (Debian package rumur, and a C compiler)"
    exit 1
  fi
done
mkdir -p "$build/models"

failed=0
for entry in "$@"; do
  # An entry is a model file, optionally followed by :NAME=VALUE,... constant overrides
  model=${entry%%:*}
  overrides=
  [ "$model" != "$entry" ] && overrides=${entry#*:}
  name=$(basename "$model" .m)
  [ -n "$overrides" ] && name=$name-$(tr ',=' '-_' <<<"$overrides" | tr 'A-Z' 'a-z')
  dir=$build/models/$name
  mkdir -p "$dir"
  if [ ! -f "$model" ]; then
    echo "[model] $name: FAIL (no file $model)"
    failed=1
    continue
  fi

  # Apply the overrides to a copy of the model
  cp "$model" "$dir/$name.m"
  for pair in ${overrides//,/ }; do
    constant=${pair%%=*}
    value=${pair#*=}
    if ! grep -q "^  $constant: [0-9]*;" "$dir/$name.m"; then
      echo "[model] $name: FAIL (no constant $constant in $model)"
      failed=1
      continue 2
    fi
    sed -i "s/^  $constant: [0-9]*;/  $constant: $value;/" "$dir/$name.m"
  done

  # Generate and compile the verifier
  echo "[model] $name: generating verifier"
  if ! rumur --deadlock-detection stuck --set-capacity 536870912 --output "$dir/$name.c" "$dir/$name.m" \
       >"$dir/rumur.log" 2>&1; then
    echo "[model] $name: FAIL (rumur error, see $dir/rumur.log)"
    failed=1
    continue
  fi
  echo "[model] $name: compiling"
  if ! cc -O2 -mcx16 -o "$dir/$name" "$dir/$name.c" -lpthread >"$dir/cc.log" 2>&1; then
    echo "[model] $name: FAIL (compile error, see $dir/cc.log)"
    failed=1
    continue
  fi

  # Run it under the time limit
  echo "[model] $name: checking (limit ${limit} s)"
  start=$(date +%s)
  timeout "$limit" "$dir/$name" >"$dir/run.log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))
  states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .* rules fired.*/\1/p' "$dir/run.log" | tail -n 1)

  # Judge the run
  if [ $rc -eq 124 ]; then
    echo "[model] $name: FAIL (time-out after ${limit} s)"
    failed=1
  elif grep -q 'No error found' "$dir/run.log" && [ $rc -eq 0 ] && [ -n "$states" ]; then
    echo "[model] $name: PASS, $states states in ${seconds} s"
  elif grep -q 'error(s) found' "$dir/run.log"; then
    cause=$(grep -A2 'error trace for' "$dir/run.log" | sed -n '3p' | sed 's/^[[:space:]]*//')
    echo "[model] $name: FAIL (${cause:-error}, trace in $dir/run.log)"
    failed=1
  else
    echo "[model] $name: FAIL (exit $rc, output not understood, see $dir/run.log)"
    failed=1
  fi
done

if [ $failed -ne 0 ]; then
  echo "[model] one or more models failed"
  exit 1
fi
echo "[model] all models passed"
