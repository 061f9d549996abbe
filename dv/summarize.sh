#!/usr/bin/env bash
# Collects test results. A test listed in the known-issues file that ran and failed does not fail the
# run. A test that did not run fails it.
set -uo pipefail
results=$1
known=$2
shift 2
passed=0
failed=0
known_failed=0
unexpected=()
for test in "$@"; do
  result=$(cat "$results/$test" 2>/dev/null || echo MISSING)
  if [ "$result" = PASS ]; then
    passed=$((passed + 1))
  elif [ "$result" = FAIL ] && grep -q "^$test\b" "$known" 2>/dev/null; then
    known_failed=$((known_failed + 1))
    echo "known issue: $test ($result)"
  else
    failed=$((failed + 1))
    unexpected+=("$test ($result)")
  fi
done
for line in "${unexpected[@]}"; do
  echo "unexpected failure: $line"
done
echo "test summary: $passed passing, $failed failing, $known_failed failing as listed known issues"
[ "$failed" -eq 0 ] && [ $((passed + known_failed)) -gt 0 ]
