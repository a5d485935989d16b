#!/usr/bin/env bash
# Run lint, elaboration, tests, formal proofs and mutants, and count the results
set -u
build=${BUILD:-build}
jobs=${JOBS:-$(nproc)}
mkdir -p "$build/static"
rm -f "$build"/static/*.result
start=$(date +%s)
pass=0
fail=0

# Run one static check and keep its verdict
static_check() {
  local label=$1 target=$2
  if make -s --no-print-directory "$target" >"$build/static/$target.log" 2>&1; then
    echo PASS >"$build/static/$target.result"
    echo "[check] $label: pass"
  else
    echo FAIL >"$build/static/$target.result"
    echo "[check] $label: FAIL"
    sed 's/^/    /' "$build/static/$target.log" | head -n 40
  fi
}
export -f static_check
export build

# Lint and elaborate every shipped unit in parallel
targets=$(
  for unit in $(make -s print-LINT_UNITS); do echo "lint-$unit"; done
  for unit in $(make -s print-ELAB_UNITS); do echo "elab-$unit"; done
  for extra in $(make -s print-ELAB_EXTRA); do echo "$extra"; done
)
(
  echo "$targets" | xargs -P "$jobs" -I{} bash -c 'static_check "{}" "{}"'
  times >"$build/static.times"
)
for target in $targets; do
  if [ "$(cat "$build/static/$target.result" 2>/dev/null)" = PASS ]; then
    pass=$((pass + 1))
  else
    fail=$((fail + 1))
  fi
done
echo "[check] static checks done after $(($(date +%s) - start)) s"

# Run the mutants beside the tests, so neither waits for the other's last runs
export CCACHE_DIR=$(realpath -m "$build")/ccache
mutants_rc=0
if [ -x dv/mutants/run_mutants.sh ]; then
  (dv/mutants/run_mutants.sh 2>&1 | tee "$build/mutants.log"; times >"$build/mutants.times") &
  mutants_pid=$!
else
  echo "[check] mutant runner missing"
  fail=$((fail + 1))
  mutants_pid=
fi

# Run the proofs beside the tests too
(
  make -s --no-print-directory formal >"$build/formal.log" 2>&1
  echo "[check] formal runner exit $?" >>"$build/formal.log"
  times >"$build/formal.times"
) &
formal_pid=$!

# Run the tests with coverage on and take their counts
(make -s --no-print-directory COVERAGE=1 test; times >"$build/test.times") | tee "$build/test.log"
line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/test.log" | tail -n 1)
if [ -z "$line" ]; then
  echo "[check] test summary missing"
  fail=$((fail + 1))
else
  pass=$((pass + $(echo "$line" | cut -d' ' -f1)))
  fail=$((fail + $(echo "$line" | cut -d' ' -f3)))
fi
echo "[check] tests done after $(($(date +%s) - start)) s"

# Merge the coverage files of that run and check them against the target
if (make -s --no-print-directory coverage; status=$?; times >"$build/coverage.times"; exit $status) 2>&1 | tee "$build/coverage.log" | grep -E '^(coverage:|\[coverage\] (FAIL|[0-9]+ coverage files|known misses))'; [ "${PIPESTATUS[0]}" -eq 0 ]; then
  pass=$((pass + 1))
  echo "[check] coverage: pass, report in $build/coverage/report.txt"
else
  fail=$((fail + 1))
  echo "[check] coverage: FAIL, report in $build/coverage/report.txt"
fi
echo "[check] coverage done after $(($(date +%s) - start)) s"

# Take the proof counts; a missing target or summary line is a failure
wait "$formal_pid"
line=$(grep -E '^formal: [0-9]+ proved, [0-9]+ failed' "$build/formal.log" | tail -n 1)
if [ -z "$line" ]; then
  echo "[check] formal summary missing, see $build/formal.log"
  tail -n 5 "$build/formal.log" | sed 's/^/    /'
  fail=$((fail + 1))
else
  echo "[check] $line"
  pass=$((pass + $(echo "$line" | awk '{print $2}')))
  fail=$((fail + $(echo "$line" | awk '{print $4}')))
fi
echo "[check] formal done after $(($(date +%s) - start)) s"

# Take the mutant counts
if [ -n "$mutants_pid" ]; then
  wait "$mutants_pid" || mutants_rc=$?
  line=$(grep -E '^mutants: [0-9]+ killed, [0-9]+ survived' "$build/mutants.log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "[check] mutant summary missing (runner exit $mutants_rc)"
    fail=$((fail + 1))
  else
    killed=$(echo "$line" | awk '{print $2}')
    survived=$(echo "$line" | awk '{print $4}')
    waived=$(echo "$line" | awk '{print $6}')
    errors=$(echo "$line" | awk '{print $8}')
    proved=$(echo "$line" | awk '{print $10}')
    pass=$((pass + killed + waived + ${proved:-0}))
    fail=$((fail + survived + errors))
  fi
  echo "[check] mutants done after $(($(date +%s) - start)) s"
fi

# Sum the processor time of every step, which sets the wall time on fewer cores
cpu_seconds() {
  awk 'END { for (i = 1; i <= 2; i++) { split($i, part, /[ms]/); total += part[1] * 60 + part[2] }
             printf "%d", total }' "$1" 2>/dev/null
}
times >"$build/check.times"
cpu=$(cpu_seconds "$build/check.times")
wall=$(($(date +%s) - start))
steps=
for step in static test coverage formal mutants; do
  steps="$steps, $step $(cpu_seconds "$build/$step.times" || echo '?') s"
done
echo "[check] wall time $wall s"
echo "[check] CPU time by step:${steps#,}"
echo "[check] CPU time $cpu s (user and system, every step), so at least $((cpu / 2)) s of wall time on 2 cores"
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
