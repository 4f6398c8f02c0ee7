#!/usr/bin/env bash
# =============================================================================
# run.sh : run VOQ image sequences and summarize them
# =============================================================================
# Usage: run.sh BUILD BINARY LOG_DIR KNOWN_LIST SEQUENCE...
# A sequence named in KNOWN_LIST that fails is reported with its reason and
# does not fail the run. A line applies to every build.
build=$1
binary=$2
logs=$3
known=$4
shift 4
mkdir -p "$logs"
pass=0
fail=0
expected=0
for name in "$@"; do
  log=$logs/$name.log
  timeout 600 "$binary" +verilator+rand+reset+2 +sequence="$name" > "$log" 2>&1
  rc=$?
  grep -E '^(MISMATCH|MISSED TARGET|PASS|FAIL)' "$log"
  listed=$(grep -P "^$name\t" "$known" | cut -f2-)
  if [ "$rc" = 0 ] && grep -q "^PASS voq_image $name:" "$log"; then
    pass=$((pass + 1))
    [ -n "$listed" ] && echo "$name ($build): passes but is listed as a known failure"
  elif [ -n "$listed" ]; then
    expected=$((expected + 1))
    echo "$name ($build): KNOWN FAILURE ($listed)"
  else
    fail=$((fail + 1))
    grep -q "^FAIL voq_image $name:" "$log" || { tail -5 "$log"; echo "FAIL voq_image $name: exit $rc"; }
  fi
done
echo "voq_image $build: $pass passed, $fail failed, $expected known failures"
[ "$fail" -eq 0 ]
