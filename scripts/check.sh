#!/usr/bin/env bash
# Run one named check and record its result
#
# Usage: scripts/check.sh [--known] NAME COMMAND...
# A check marked --known is a listed known issue: its failure is recorded as
# KNOWN and does not fail the run.
set -u
known=0
if [ "${1:-}" = "--known" ]; then
  known=1
  shift
fi
name=$1
shift
logs=${CHECK_LOGS:-build/logs}
mkdir -p "$logs"
log=$logs/$name.log
start=$(date +%s)
if "$@" >"$log" 2>&1; then
  result=PASS
elif [ $known -eq 1 ]; then
  result=KNOWN
else
  result=FAIL
fi
echo "$result $name" >>build/results.txt

# Print the report in one write, so that checks running side by side never mix lines
report="[check] $name"$'\n'"  $result in $(($(date +%s) - start)) s"
if [ "$result" != PASS ]; then
  report+=$'\n'$(tail -n 15 "$log" | sed 's/^/  | /')
fi
printf '%s\n' "$report"
exit 0
