#!/usr/bin/env bash
# Count test results against the known-failure list
set -u
. "$(dirname "$0")/known_list.sh"
results=$1
shift
known=dv/known_failures.txt
pass=0 fail=0 xfail=0
for name in "$@"; do
  r=$(cat "$results/$name.result" 2>/dev/null || echo MISSING)
  if [ "$r" = PASS ]; then
    pass=$((pass + 1))
  elif known_has "$known" "$name"; then
    echo "[summary] $name: known failure ($r), listed in $known"
    xfail=$((xfail + 1))
  else
    echo "[summary] $name: $r"
    fail=$((fail + 1))
  fi
done
echo "[summary] known failures: $xfail"
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
