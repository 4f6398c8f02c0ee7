#!/usr/bin/env bash
# =============================================================================
# run.sh : run matching engine sequences of one build
# =============================================================================
# Usage: run.sh BUILD BINARY LOG_DIR KNOWN_LIST SEQUENCE...
# KNOWN_LIST lines are BUILD/SEQUENCE, a tab and the reason. A listed
# sequence that fails is reported and does not fail the run.
build=$1
binary=$2
logs=$3
known=$4
shift 4

[ -x "$binary" ] || { echo "FAIL match $build: no binary $binary"; exit 1; }
[ -r "$known" ] || { echo "FAIL match $build: no known-failures list $known"; exit 1; }
mkdir -p "$logs"

pass=0
fail=0
expected=0
for name in "$@"; do
  log=$logs/$name.log
  timeout 600 "$binary" +verilator+rand+reset+2 +sequence="$name" > "$log" 2>&1
  rc=$?
  grep -E '^(MISMATCH|MISSED TARGET|PASS|FAIL)' "$log" | head -20
  listed=$(grep -P "^$build/$name\t" "$known" | cut -f2-)

  if [ "$rc" = 0 ] && grep -q "^PASS match $name:" "$log"; then
    pass=$((pass + 1))
    [ -n "$listed" ] && echo "$build/$name: passes but is listed as a known failure"
  elif [ -n "$listed" ]; then
    expected=$((expected + 1))
    echo "$build/$name: KNOWN FAILURE ($listed)"
  else
    fail=$((fail + 1))
    grep -q "^FAIL match $name:" "$log" || { tail -5 "$log"; echo "FAIL match $name: exit $rc"; }
  fi
done

echo "match $build: $pass passed, $fail failed, $expected known failures"
[ "$fail" -eq 0 ]
