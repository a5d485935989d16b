#!/usr/bin/env bash
# Merge the coverage files of the last test run and report against the target
set -u
build=$1
shift
dir=$build/coverage
rm -rf "$dir"
mkdir -p "$dir"

# Check that every test left a readable coverage file. A listed known failure
# stops at its failed check before Verilator writes the file, so it is left out.
known=$(grep -v '^#' dv/known_failures.txt 2>/dev/null | awk '{print $1}')
files=()
missing=0
for name in "$@"; do
  file=$build/tests/$name/coverage.dat
  result=$(cat "$build/results/$name.result" 2>/dev/null || echo MISSING)
  if [ "$result" != PASS ] && grep -qx "$name" <<<"$known"; then
    echo "[coverage] $name: left out, a known failure ($result) writes no coverage file"
    continue
  fi
  if [ ! -r "$file" ] || ! head -n 1 "$file" | grep -q '^# SystemC::Coverage' ||
     grep -a -q -v -E "^(#.*|C '.*' [0-9]+)$" "$file"; then
    echo "[coverage] $name: coverage file missing or unreadable ($file)"
    missing=$((missing + 1))
  else
    files+=("$file")
  fi
done
echo "[coverage] ${#files[@]} coverage files, $missing missing"
if [ ${#files[@]} -eq 0 ]; then
  echo "coverage: no coverage file"
  exit 1
fi

# Merge them, then write the LCOV file and the annotated sources
if ! verilator_coverage --write "$dir/merged.dat" "${files[@]}" >"$dir/merge.log" 2>&1; then
  echo "[coverage] merge failed, see $dir/merge.log"
  sed 's/^/    /' "$dir/merge.log" | head -n 20
  echo "coverage: merge failed"
  exit 1
fi
verilator_coverage --write-info "$dir/coverage.info" "$dir/merged.dat" >>"$dir/merge.log" 2>&1
verilator_coverage --annotate "$dir/annotated" --annotate-min 1 "$dir/merged.dat" >>"$dir/merge.log" 2>&1
echo "[coverage] merged into $dir/merged.dat, LCOV file $dir/coverage.info, annotated sources in $dir/annotated"

# Compute the figures with the exclusions applied
python3 dv/scripts/coverage.py --missing "$missing" "$dir/merged.dat" dv/coverage/exclusions.txt | tee "$dir/report.txt"
exit "${PIPESTATUS[0]}"
