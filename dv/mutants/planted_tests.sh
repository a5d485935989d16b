#!/usr/bin/env bash
# Planted test bugs
set -u -o pipefail
build=$(realpath -m "${BUILD:-build}")/planted
tree=$build/tree
patch=$PWD/dv/mutants/planted_tests.patch
tests=(top_reset_first top_resync_first)

# Start from a fresh copy of the committed tree, so that no earlier model is reused. The compiler cache
# is kept, because it is keyed by the generated C++ and so cannot return objects of another testbench.
if [ -d "$tree" ]; then git worktree remove --force "$tree" || exit 1; fi
rm -rf "$tree" "$build/build"
git worktree prune
export CCACHE_DIR=$build/ccache
mkdir -p "$build"
echo "[planted] copy of $(git rev-parse --short HEAD) in $tree"
git worktree add --quiet --detach "$tree" HEAD || exit 1

# Apply the planted bugs
if ! git -C "$tree" apply "$patch"; then
  echo "[planted] FAIL: $patch does not apply"
  git worktree remove --force "$tree"
  exit 1
fi

# Run both tests on the copy, plain
start=$(date +%s)
make -C "$tree" --no-print-directory BUILD="$build/build" COVERAGE=0 JOBS=2 -j2 \
  $(printf 'test-%s ' "${tests[@]}") 2>&1 | sed 's/^/[planted] /'
echo "[planted] build and runs took $(($(date +%s) - start)) s"

# Each test must fail on its own checks, not on a build error or a hang
caught=0
for test in "${tests[@]}"; do
  result=$(cat "$build/build/results/$test.result" 2>/dev/null || echo MISSING)
  log=$build/build/tests/$test/run.log
  checks=$(grep -c '^\[tb\] check failed' "$log" 2>/dev/null)
  grep -E '^\[tb\] check failed|^TEST FAILED' "$log" 2>/dev/null | sed "s/^/[planted] $test: /"
  if [ "$result" = FAIL ] && [ "${checks:-0}" -gt 0 ] && ! grep -q 'watchdog' "$log"; then
    echo "[planted] $test: caught by $checks checks"
    caught=$((caught + 1))
  else
    echo "[planted] $test: NOT caught (result $result, see $log)"
  fi
done

# Keep the logs, drop the copy
git worktree remove --force "$tree"
echo "planted: $caught of ${#tests[@]} caught"
[ "$caught" -eq "${#tests[@]}" ]
