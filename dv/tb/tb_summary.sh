#!/bin/sh
dir=$1
known=$2
shift 2

passed=0
failed=0
unexpected=0
summary=$dir/results.txt
: > "$summary"

for test in "$@"; do
  log=$dir/results/$test.log
  if grep -q "^PASS $test " "$log" 2>/dev/null; then
    passed=$((passed + 1))
    echo "PASS $test" >> "$summary"
    continue
  fi
  failed=$((failed + 1))
  reason=$(grep -m1 "^FAIL $test" "$log" 2>/dev/null | sed "s/^FAIL $test *//")
  [ -n "$reason" ] || reason="no result line"
  listed=""
  if [ -f "$known" ]; then
    listed=$(grep -v '^[[:space:]]*#' "$known" | awk -v name="$test" '$1 == name { $1 = ""; print; exit }')
  fi
  if [ -n "$listed" ] || { [ -f "$known" ] && grep -q "^$test\$" "$known"; }; then
    echo "KNOWN $test $reason (listed:$listed)" >> "$summary"
  else
    unexpected=$((unexpected + 1))
    echo "FAIL $test $reason" >> "$summary"
  fi
done

grep -v '^PASS' "$summary"
echo "$passed passed, $failed failed" | tee -a "$summary"
[ "$unexpected" -eq 0 ]
