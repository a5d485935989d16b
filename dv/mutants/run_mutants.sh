#!/usr/bin/env bash
# Apply each mutant of the joined units to a copy of the tree and run its test
set -u
table=dv/mutants/mutants.tsv
units=$(grep -v '^#' dv/mutants/units.txt | awk '{print $1}')
work=${BUILD:-build}/mutants
rm -rf "$work"
mkdir -p "$work"

# Prove a survivor listed as equivalent again, so that a stale proof fails
check_survivor() {
  local id=$1 test=$2 where=$3 command
  command=$(awk -F'\t' -v id="$id" '$1 == id {print $2}' dv/mutants/equivalent.txt)
  if [ -z "$command" ]; then
    echo "[mutant] $id: SURVIVED $test ($where)"
    echo SURVIVED >"$work/$id.verdict"
  elif BUILD=$work/proofs bash -c "$command" >"$work/$id.proof.log" 2>&1; then
    echo "[mutant] $id: survived $test, proved equivalent"
    echo PROVED >"$work/$id.verdict"
  else
    echo "[mutant] $id: survived $test and its equivalence proof failed, see $work/$id.proof.log"
    echo ERROR >"$work/$id.verdict"
  fi
}

run_one() {
  local id=$1 unit class file line old new test
  IFS=$'\t' read -r id unit class file line old new test < <(awk -F'\t' -v id="$1" '$1 == id' "$table")
  local copy=$work/$id
  mkdir -p "$copy"
  cp -r Makefile rtl dv "$copy"/

  # Apply the fault where the drawn text still stands
  if ! python3 dv/mutants/apply.py "$copy/$file" "$line" "$old" "$new" "$copy/$file"; then
    echo "[mutant] $id: ERROR the drawn text of $file:$line is gone or ambiguous"
    echo ERROR >"$work/$id.verdict"
    return
  fi

  # Build the mutant plain, without coverage
  (cd "$copy" && BUILD=build COVERAGE=0 make -s --no-print-directory "test-$test" >run.log 2>&1)
  local result
  result=$(cat "$copy/build/results/$test.result" 2>/dev/null || echo MISSING)
  case $result in
    FAIL) echo "[mutant] $id: killed by $test"; echo KILLED >"$work/$id.verdict" ;;
    PASS) check_survivor "$id" "$test" "$file:$line" ;;
    *) echo "[mutant] $id: ERROR ($result) in $test"; echo ERROR >"$work/$id.verdict" ;;
  esac
  rm -rf "$copy/build/tests"
}
export -f run_one check_survivor
export work

# Run the rows of the joined units in parallel
rows=$(awk -F'\t' '$1 ~ /^[0-9]+$/ {print $1, $2}' "$table" | while read -r id unit; do
  if grep -qx "$unit" <<<"$units"; then echo "$id"; fi
done)
echo "[mutant] running $(echo "$rows" | grep -c .) mutants"
export table

# Share one compiler cache between the copies, also outside make check
export CCACHE_DIR=${CCACHE_DIR:-$(realpath -m "${BUILD:-build}")/ccache}

# Run the first mutant of each model before the others. A mutant changes one or two of the model's
# C++ files, so the later mutants of that model take the rest from the compiler cache.
tests=$(for id in $rows; do awk -F'\t' -v id="$id" '$1 == id {print $8}' "$table"; done | sort -u)
declare -A model
while read -r test key; do
  model[$test]=$key
done < <(paste -d ' ' <(echo "$tests") <(make -s --no-print-directory COVERAGE=0 $(sed 's/.*/print-&_KEY/' <<<"$tests")))
first= rest= seen=
for id in $rows; do
  key=${model[$(awk -F'\t' -v id="$id" '$1 == id {print $8}' "$table")]:-}
  if [ -n "$key" ] && grep -qxF -- "$key" <<<"$seen"; then
    rest="$rest $id"
  else
    first="$first $id"
    seen="$seen"$'\n'"$key"
  fi
done
echo "[mutant] first mutant of each model:$first"
for wave in "$first" "$rest"; do
  echo "$wave" | tr ' ' '\n' | grep . | xargs -P "${JOBS:-$(nproc)}" -I{} bash -c 'run_one {}'
done

# Count verdicts: waived survivors are listed in waivers.txt, and any other
# survivor that is not proved equivalent fails
killed=0 survived=0 waived=0 errors=0 proved=0
for id in $rows; do
  case $(cat "$work/$id.verdict" 2>/dev/null) in
    KILLED) killed=$((killed + 1)) ;;
    PROVED) proved=$((proved + 1)) ;;
    SURVIVED)
      if grep -q "^$id[[:space:]]" dv/mutants/waivers.txt 2>/dev/null; then
        waived=$((waived + 1))
      else
        survived=$((survived + 1))
      fi
      ;;
    *) errors=$((errors + 1)) ;;
  esac
done
echo "mutants: $killed killed, $survived survived, $waived waived, $errors errors, $proved proved"
[ $survived -eq 0 ] && [ $errors -eq 0 ]
