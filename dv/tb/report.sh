#!/usr/bin/env bash
# =============================================================================
# report.sh : print case logs of one build and their summary
# =============================================================================
# Usage: report.sh BUILD LOG_DIR CASE...
build=$1
logs=$2
shift 2
pass=0
fail=0
for case in "$@"; do
  name=$(basename "$case" .case)
  cat "$logs/$name.log"
  if [ "$(cat "$logs/$name.rc" 2>/dev/null)" = 0 ]; then
    pass=$((pass + 1))
  else
    fail=$((fail + 1))
    grep -q "^$name: FAIL" "$logs/$name.log" || echo "$name: FAIL (exit $(cat "$logs/$name.rc" 2>/dev/null))"
  fi
done
echo "top $build: $pass passed, $fail failed"
[ "$fail" -eq 0 ]
