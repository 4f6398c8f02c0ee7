#!/usr/bin/env bash
# =============================================================================
# report.sh : print case logs of one build and their summary
# =============================================================================
# Usage: report.sh BUILD LOG_DIR CASE...
# A case named in dv/tests/known_failures.txt that fails is reported as known
# and does not fail the run. Each such line carries its reason.
build=$1
logs=$2
shift 2
known=dv/tests/known_failures.txt
pass=0
fail=0
expected=0
for case in "$@"; do
  name=$(basename "$case" .case)
  cat "$logs/$name.log"
  if [ "$(cat "$logs/$name.rc" 2>/dev/null)" = 0 ]; then
    pass=$((pass + 1))
    grep -q "^$name\b" "$known" && echo "$name: passes but is listed as a known failure"
  elif grep -q "^$name\b" "$known"; then
    expected=$((expected + 1))
    echo "$name: KNOWN FAILURE ($(grep "^$name\b" "$known" | cut -s -f2-))"
  else
    fail=$((fail + 1))
    grep -q "^$name: FAIL" "$logs/$name.log" || echo "$name: FAIL (exit $(cat "$logs/$name.rc" 2>/dev/null))"
  fi
done
echo "top $build: $pass passed, $fail failed, $expected known failures"
[ "$fail" -eq 0 ]
