#!/usr/bin/env bash
# Count proof verdicts: summary.sh RESULT_DIR NAME...
set -u
results=$1
shift
proved=0 failed=0
for name in "$@"; do
  read -r verdict took kind <"$results/$name.result" 2>/dev/null || verdict=MISSING
  if [ "$verdict" = PASS ]; then
    echo "[formal] $name: proved, $kind, $took s"
    proved=$((proved + 1))
  else
    echo "[formal] $name: FAILED (${verdict:-MISSING})"
    failed=$((failed + 1))
  fi
done
echo "formal: $proved proved, $failed failed"
[ $failed -eq 0 ]
