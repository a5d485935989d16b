#!/usr/bin/env bash
# Run lint, elaboration, tests and mutants, and count the results
set -u
build=${BUILD:-build}
mkdir -p "$build"
pass=0
fail=0

count() {
  local label=$1
  shift
  echo "[check] $label"
  if "$@"; then
    pass=$((pass + 1))
    echo "[check] $label: pass"
  else
    fail=$((fail + 1))
    echo "[check] $label: FAIL"
  fi
}

# Lint and elaborate every shipped unit
for unit in $(make -s print-LINT_UNITS); do
  count "lint $unit" make -s --no-print-directory lint-"$unit"
done
for unit in $(make -s print-ELAB_UNITS); do
  count "elab $unit" make -s --no-print-directory elab-"$unit"
done
for extra in $(make -s print-ELAB_EXTRA); do
  count "elab $extra" make -s --no-print-directory "$extra"
done

# Run the tests and take their counts
make -s --no-print-directory test | tee "$build/test.log"
line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/test.log" | tail -n 1)
if [ -z "$line" ]; then
  echo "[check] test summary missing"
  fail=$((fail + 1))
else
  pass=$((pass + $(echo "$line" | cut -d' ' -f1)))
  fail=$((fail + $(echo "$line" | cut -d' ' -f3)))
fi

# Run the mutants of units whose tests pass
if [ -x dv/mutants/run_mutants.sh ]; then
  dv/mutants/run_mutants.sh | tee "$build/mutants.log"
  line=$(grep -E '^mutants: [0-9]+ killed, [0-9]+ survived' "$build/mutants.log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "[check] mutant summary missing"
    fail=$((fail + 1))
  else
    killed=$(echo "$line" | awk '{print $2}')
    survived=$(echo "$line" | awk '{print $4}')
    waived=$(echo "$line" | awk '{print $6}')
    errors=$(echo "$line" | awk '{print $8}')
    pass=$((pass + killed + waived))
    fail=$((fail + survived + errors))
  fi
fi

echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
