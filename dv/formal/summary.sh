#!/usr/bin/env bash
# Count proof verdicts against the known-failure list: summary.sh RESULT_DIR NAME...
set -u
. "$(dirname "$0")/../scripts/known_list.sh"
results=$1
shift
known=dv/known_failures.txt
proved=0 failed=0 xfail=0
for name in "$@"; do
  read -r verdict took kind <"$results/$name.result" 2>/dev/null || verdict=MISSING
  if [ "$verdict" = PASS ]; then
    echo "[formal] $name: proved, $kind, $took s"
    proved=$((proved + 1))
  elif known_has "$known" "formal-$name"; then
    echo "[formal] $name: known failure (${verdict:-MISSING}, $kind, $took s), listed in $known"
    xfail=$((xfail + 1))
  else
    echo "[formal] $name: FAILED (${verdict:-MISSING})"
    failed=$((failed + 1))
  fi
done
echo "[formal] known failures: $xfail"
echo "formal: $proved proved, $failed failed"
[ $failed -eq 0 ]
