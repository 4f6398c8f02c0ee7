#!/usr/bin/env bash
# =============================================================================
# run.sh : run the sequences of one ITM unit testbench
# =============================================================================
# Usage: run.sh UNIT BINARY LOG_DIR KNOWN_LIST SEQUENCE...
# KNOWN_LIST lines are SEQUENCE, a tab and the reason. A listed sequence that
# fails is reported and does not fail the run.
unit=$1
binary=$2
logs=$3
known=$4
shift 4

[ -x "$binary" ] || { echo "FAIL $unit: no binary $binary"; exit 1; }
[ -r "$known" ] || { echo "FAIL $unit: no known-failures list $known"; exit 1; }
[ "$#" -gt 0 ] || { echo "FAIL $unit: no sequences"; exit 1; }
mkdir -p "$logs"

pass=0
fail=0
expected=0
for name in "$@"; do
  log=$logs/$name.log
  timeout 600 "$binary" +verilator+rand+reset+2 +sequence="$name" > "$log" 2>&1
  rc=$?
  grep -E '^(MISMATCH|MISSED TARGET|PASS|FAIL)' "$log" | head -20
  listed=$(grep -P "^$name\t" "$known" | cut -f2-)

  if [ "$rc" = 0 ] && grep -q "^PASS $unit $name:" "$log"; then
    pass=$((pass + 1))
    [ -n "$listed" ] && echo "$unit/$name: passes but is listed as a known failure"
  elif [ -n "$listed" ]; then
    expected=$((expected + 1))
    echo "$unit/$name: KNOWN FAILURE ($listed)"
  else
    fail=$((fail + 1))
    grep -q "^FAIL $unit $name:" "$log" || { tail -5 "$log"; echo "FAIL $unit $name: exit $rc"; }
  fi
done

echo "$unit: $pass passed, $fail failed, $expected known failures"
[ "$fail" -eq 0 ]
