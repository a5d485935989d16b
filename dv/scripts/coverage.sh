#!/usr/bin/env bash
# Merge the coverage files of the last test run and report against the target
set -u
. "$(dirname "$0")/known_list.sh"
build=$1
shift
dir=$build/coverage
rm -rf "$dir"
mkdir -p "$dir"

# Say why a test left no readable coverage file
why_missing() {
  local name=$1 result=$2 test_dir=$build/tests/$1 why
  case $result in
    MISSING) why="the test did not run (no result file)" ;;
    BUILD_ERROR) why="its model did not build" ;;
    *) why="result $result" ;;
  esac
  if [ -r "$test_dir/exit_code" ]; then
    why="$why, exit $(cat "$test_dir/exit_code")"
  fi
  if [ -r "$test_dir/run.log" ]; then
    local last
    last=$(grep -a -E '%Error|%Fatal|TEST FAILED|Segmentation|Killed|Aborted' "$test_dir/run.log" | tail -n 1 | cut -c1-160)
    [ -n "$last" ] && why="$why, last error: $last"
  elif [ "$result" != MISSING ] && [ "$result" != BUILD_ERROR ]; then
    why="$why, no run log"
  fi
  if known_has dv/known_failures.txt "$name"; then
    why="$why (a known failure)"
  fi
  echo "$why"
}

# Check that every test left a readable coverage file, a failed one included
files=()
: >"$dir/missing.txt"
for name in "$@"; do
  file=$build/tests/$name/coverage.dat
  result=$(cat "$build/results/$name.result" 2>/dev/null || echo MISSING)
  if [ ! -r "$file" ] || ! head -n 1 "$file" | grep -q '^# SystemC::Coverage' ||
     grep -a -q -v -E "^(#.*|C '.*' [0-9]+)$" "$file"; then
    why=$(why_missing "$name" "$result")
    [ -e "$file" ] && why="file unreadable or malformed, $why"
    echo "[coverage] $name: no coverage file, $why"
    printf '%s\t%s\n' "$name" "$why" >>"$dir/missing.txt"
  else
    [ "$result" = PASS ] || echo "[coverage] $name: $result, counted up to its stop"
    files+=("$file")
  fi
done
echo "[coverage] ${#files[@]} coverage files, $(wc -l <"$dir/missing.txt") missing"
if [ ${#files[@]} -eq 0 ]; then
  echo "coverage: no coverage file"
  exit 1
fi

# Merge them, then write the LCOV file and the annotated sources
echo "[coverage] merging"
if ! verilator_coverage --write "$dir/merged.dat" "${files[@]}" >"$dir/merge.log" 2>&1; then
  echo "[coverage] merge failed, see $dir/merge.log"
  sed 's/^/    /' "$dir/merge.log" | head -n 20
  echo "coverage: merge failed"
  exit 1
fi
verilator_coverage --write-info "$dir/coverage.info" "$dir/merged.dat" >>"$dir/merge.log" 2>&1
verilator_coverage --annotate "$dir/annotated" --annotate-min 1 "$dir/merged.dat" >>"$dir/merge.log" 2>&1
echo "[coverage] merged into $dir/merged.dat, LCOV file $dir/coverage.info, annotated sources in $dir/annotated"

# Compute the figures with the exclusions and the known misses applied
python3 dv/scripts/coverage.py --missing "$dir/missing.txt" --known-misses dv/coverage/known_misses.txt \
  "$dir/merged.dat" dv/coverage/exclusions.txt | tee "$dir/report.txt"
exit "${PIPESTATUS[0]}"
