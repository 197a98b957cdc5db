#!/usr/bin/env bash
# Summarize recorded check results
set -u
results=build/results.txt
if [ ! -s "$results" ]; then
  echo "no check results recorded"
  echo "0 passed, 1 failed"
  exit 1
fi
passed=$(grep -c '^PASS ' "$results")
failed=$(grep -c '^FAIL ' "$results")
known=$(grep -c '^KNOWN ' "$results")
echo "---- check summary ----"
grep -v '^PASS ' "$results" | sed 's/^/  /'

# Count a check recorded twice as failed, because two runs of it share one log
twice=$(awk '{print $2}' "$results" | sort | uniq -d)
if [ -n "$twice" ]; then
  echo "$twice" | sed 's/^/  recorded twice: /'
  failed=$((failed + $(echo "$twice" | wc -l)))
fi
if [ "$known" -gt 0 ]; then
  echo "$known listed known issue(s) failed as expected (doc/known_issues.rst)"
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
