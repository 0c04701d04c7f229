#!/usr/bin/env bash
# Count the runs of make test and fail on any failure not listed in dv/known_failures.txt
set -u
dir=$1
shift
list=$(dirname "$0")/known_failures.txt
known=$(awk '!/^#/ && NF { print $1 }' "$list") || exit 1
passed=0
failed=0
unknown=0
for run in "$@"; do
  result=$(cat "$dir/$run.result" 2> /dev/null)
  if [ "$result" = pass ]; then
    passed=$((passed + 1))
    continue
  fi
  failed=$((failed + 1))
  if grep -qx "${run%.s*}" <<< "$known"; then
    echo "known failure: $run"
  else
    unknown=$((unknown + 1))
  fi
done
echo "$passed passed, $((failed - unknown)) known failures, $unknown unexpected failures"
[ "$unknown" -eq 0 ] && [ "$passed" -gt 0 ]
